Chindwin-NPU microarchitecture
==============================

This document describes the units inside ``chw_top`` and the contracts between them. The shared types are in ``rtl/pkg/chw_pkg.sv``. What is seen from outside is in ``interface.rst``.

The main path runs from the DMA into the scratchpad, then through the tile sequencer, the feeders and their skew lines, the PE array, the drain checker and post-processing, and back into the scratchpad. The dataflow is output-stationary with im2col mapping, after sections 1.2, 2.2 and 2.3 of the article "Systolic array architecture and DNN acceleration: FORTALESA fault-tolerant design analysis".

.. list-table::
   :header-rows: 1

   * - Unit
     - Module
     - Job
   * - Control interface
     - ``chw_ctrl``
     - AXI4-Lite slave, registers, job and completion queues, interrupts, fault records, counters, alert synchronizer
   * - Command processor
     - ``chw_cmd``
     - Descriptor fetch and validation, job and layer sequencing, mode state machine, abort
   * - DMA
     - ``chw_dma``
     - AXI4 master, descriptor reads, 3-D strided transfers
   * - Scratchpad
     - ``chw_spad``
     - 16 SECDED banks, lane arbitration, partial-write read-modify-write, init sweep
   * - Tile sequencer
     - ``chw_tileseq``
     - Tile loop, tile tags, issue credits, cursors, per-row im2col bases
   * - Feeders
     - ``chw_feed``
     - Fetch lanes, padding, INT4 masking, chain lanes, skew lines, parity checks
   * - PE array
     - ``chw_array``, ``chw_pe``
     - 32x32 PEs on interleaved chains, shadow accumulators, drain chains
   * - Drain checker
     - ``chw_drain``
     - Deskew, compare and vote, hold buffer, retire, credit return, fault events
   * - Post-processing
     - ``chw_post``
     - Bias, requantization, residual, clamp, pooling, writeback

Scratchpad lanes
----------------

Every client reaches the scratchpad through lanes with a valid and ready handshake on a ``spad_req_t``. A request holds its value while valid is high and ready is low. Ready may depend on valid in the same cycle, so a client drives its request from registers and never makes valid depend on ready. A read returns its ``spad_rsp_t`` on the lane exactly ``SPAD_RD_LATENCY`` (6) cycles after the handshake cycle. Responses on one lane therefore come back in request order. A write has no response.

The word address ``addr`` is a 17-bit word index (byte address bits 19:3). Bank = addr[3:0] ^ addr[7:4] ^ addr[11:8] ^ addr[15:12] and row = addr[16:4]. A row at or above 6,144 is out of range: such a read returns ``poison`` set and data zero, such a write is dropped, and both raise ``range_error`` in ``o_ecc_event``.

A write with ``mask`` = 0xFF stores the word. A write with another non-zero mask is a read-modify-write that holds its bank from the read to the write. Where that read finds an uncorrectable word, the merged word is stored with the check bits of the merged data XORed with a fixed double-error syndrome, so that it keeps reading as uncorrectable. A read returns corrected data, ``parity`` (bit i is the even parity of byte i of the returned data) and ``poison`` for an uncorrectable word.

Each bank serves one access per cycle, granted round robin among the requesting lanes. No lane accepts a request before the init sweep has ended.

``o_ecc_event`` carries one-cycle flags for a corrected read, an uncorrectable read and an out-of-range access, with the word address.

Command processor and DMA
-------------------------

The command processor reads descriptors through the DMA's read engine with a ``fetch_req_t`` of a 32-byte aligned address and a beat count. Every requested beat comes back in order, with ``last`` on the final one and ``error`` on beats whose response was not OKAY. Beats are not back-pressured, so the command processor requests only what it has room for.

A transfer is an ``xfer_t`` handed over with valid and ready. The DMA runs one transfer at a time and pulses ``o_xfer_done`` once per transfer with an ``xfer_result_t``. ``error`` reports a bus error with the address and response of the first failing burst. ``poison`` reports an uncorrectable scratchpad word read by a store, with the scratchpad byte address in ``addr``. While ``i_stop`` is high the DMA issues no new burst. ``o_idle`` is high when no burst is outstanding and no transfer or fetch is in progress.

Compute layers
--------------

The command processor holds the decoded ``layer_cfg_t`` stable from ``o_layer_start`` to ``i_layer_done``. The start pulse goes to the sequencer and to post-processing. Post-processing pulses ``o_layer_done`` when the last write of the layer's last tile has been accepted by the scratchpad.

``o_layer_abort`` stops tile issue. Tiles already issued run through the array and the drain checker. The compute units report idle once nothing of the layer is left in them.

Tiles
-----

A tile is R pixels by W channels, with (R, W) of (32, 32) in PERF, (32, 16) in DUAL and (16, 16) in TRIPLE. The reduction length K is ``KH * KW * C_IN`` for INT8 and ``KH * KW * ceil(C_IN / 2)`` for INT4. The sequencer walks channel bands of width W (outer loop) and pixel blocks of R (inner loop). It issues one ``tile_cmd_t`` and the ``row_base_t`` array per tile.

Row r of a tile is output pixel p = ``pixel_base + r``, at (oy, ox). Its row base holds y = oy * s - ``PAD_TOP``, x = ox * s - ``PAD_LEFT`` and addr = ``IN_BASE + y * IN_ROW_PITCH + x * IN_PITCH`` modulo 2^20. The sequencer computes these by stepping, without a divider or a general multiplier. Rows at or beyond ``tag.pixels`` are not used. ``wgt_addr`` is the weight vector address of the band's first channel. The tag's ``pos`` holds the output position and output address of row 0.

Issue credits
~~~~~~~~~~~~~

The sequencer holds ``HOLD_SLOTS`` credits after reset and spends one for each tile it issues. The drain checker returns exactly one credit per tile, when post-processing has accepted the tile's last pixel or when the checker discards the tile. Credits are not tied to a layer.

Chain lanes and skew
--------------------

The feeder drives 2N activation chain lanes (``o_act[i][p]``, row i, parity p) and 2N weight chain lanes (``o_wgt[j][p]``, column j, parity p). Activation chain (i, p) passes the PEs (i, j) with j mod 2 = p, and weight chain (j, p) passes the PEs (i, j) with i mod 2 = p, one PE per cycle. Both activation lanes of row i are delayed by floor(i/2) cycles and both weight lanes of column j by floor(j/2), so PE (i, j) sees operand n at cycle n + floor(i/2) + floor(j/2) after it enters unskewed. Each chain lane has its own byte register and skew line (``chw_keep_reg``), including lanes that carry the same byte, so that synthesis cannot merge the copies.

The control flags (``valid``, ``first``, ``last``, ``int4``) travel on the activation lanes with their data. A bubble has ``valid`` low on every lane in the same cycle. A PE accumulates only valid operands, starts its sum on ``first``, and on ``last`` moves the finished sum into its shadow register.

Mode routing in the feeder: in PERF, activation fetch lane i drives both lanes of row i and weight fetch lane j drives both lanes of column j. In DUAL, weight fetch lane c drives both lanes of columns 2c and 2c+1. In TRIPLE, activation fetch lane r drives both lanes of rows 2r and 2r+1 and weight fetch lane c drives columns 2c and 2c+1. Idle lanes carry zero with ``valid`` low.

The feeder pushes a ``tile_tag_t`` to the drain checker once per tile, after the tile's last operand has passed the lane parity checks, with ``parity_error`` set where any lane found one.

Pixels to post-processing
-------------------------

The drain checker sends one output pixel per handshake: a ``pix_hdr_t`` with the tag, the tile row ``index`` and ``tile_last`` on the tile's final pixel, and one accumulator per channel lane of the band. Pixels of a tile come in increasing row order, only rows below ``tag.pixels``, and tiles in issue order. Lanes at or above ``tag.channels`` are don't care.
