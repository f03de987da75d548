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

``o_ecc_event`` carries one-cycle flags for a corrected read, an uncorrectable read and an out-of-range access in any bank, with one word address: the lowest bank's uncorrectable word, else the lowest out-of-range access, else the lowest corrected word. ``o_ecc_count`` carries, in the same cycle, the number of banks that found a corrected and an uncorrectable word, which the control interface adds to its counters.

Command processor and DMA
-------------------------

The command processor reads descriptors through the DMA's read engine with a ``fetch_req_t`` of a 32-byte aligned address and a beat count. Every requested beat comes back in order, with ``last`` on the final one and ``error`` on beats whose response was not OKAY. Beats are not back-pressured, so the command processor requests only what it has room for.

A transfer is an ``xfer_t`` handed over with valid and ready. The DMA runs one transfer at a time and pulses ``o_xfer_done`` once per transfer with an ``xfer_result_t``. ``error`` reports a bus error with the address and response of the first failing burst. ``poison`` reports an uncorrectable scratchpad word read by a store, with the scratchpad byte address in ``addr``. While ``i_stop`` is high the DMA issues no new burst. ``o_idle`` is high when no burst is outstanding on the bus. A transfer paused by ``i_stop`` therefore reads as idle, so that the block can be reset after a stop. A fetch whose request was accepted still returns all its beats.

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

The sequencer holds ``HOLD_SLOTS`` credits after reset and spends one for each tile it issues. The drain checker returns exactly one credit per tile that reaches it, when post-processing has accepted the tile's last pixel or when the checker discards the tile. The sequencer refills its credits at each layer start. A layer starts only when every unit downstream is idle, so every credit is home by then, and the refill restores the credits of tiles that an abort dropped in the feeder before they made a tag.

Chain lanes and skew
--------------------

The feeder drives 2N activation chain lanes (``o_act[i][p]``, row i, parity p) and 2N weight chain lanes (``o_wgt[j][p]``, column j, parity p). Activation chain (i, p) passes the PEs (i, j) with j mod 2 = p, and weight chain (j, p) passes the PEs (i, j) with i mod 2 = p, one PE per cycle. Both activation lanes of row i are delayed by floor(i/2) cycles and both weight lanes of column j by floor(j/2), so PE (i, j) sees operand n at cycle n + floor(i/2) + floor(j/2) after it enters unskewed. Each chain lane has its own byte register and skew line (``chw_keep_reg``), including lanes that carry the same byte, so that synthesis cannot merge the copies.

The control flags (``valid``, ``first``, ``last``, ``int4``) travel on the activation lanes with their data. A bubble has ``valid`` low on every lane in the same cycle. A PE accumulates only valid operands, starts its sum on ``first``, and on ``last`` moves the finished sum into its shadow register.

Mode routing in the feeder: in PERF, activation fetch lane i drives both lanes of row i and weight fetch lane j drives both lanes of column j. In DUAL, weight fetch lane c drives both lanes of columns 2c and 2c+1. In TRIPLE, activation fetch lane r drives both lanes of rows 2r and 2r+1 and weight fetch lane c drives columns 2c and 2c+1. Idle lanes carry zero with ``valid`` low.

The feeder pushes a ``tile_tag_t`` to the drain checker once per tile, after the tile's last operand has passed the lane parity checks, with ``parity_error`` set where any lane found one.

Pixels to post-processing
-------------------------

The drain checker sends one output pixel per handshake: a ``pix_hdr_t`` with the tag, the tile row ``index`` and ``tile_last`` on the tile's final pixel, and one accumulator per channel lane of the band. Pixels of a tile come in increasing row order, only rows below ``tag.pixels``, and tiles in issue order. Lanes at or above ``tag.channels`` are don't care.

Re-tiling and rewind
--------------------

The sequencer keeps two cursors. The issue cursor is the first tile that the feeder has not yet taken, and the retire cursor is the oldest tile that has been taken and not yet retired. A cursor holds the channel base of its band, the band width (N or N/2), which half of a split band it is in, the first pixel of the tile, and the restart pixel of any half still pending. Beside the pixel index it keeps the stepped output position, input position and addresses of that pixel, so that generation can resume there without a multiply. The sequencer records the cursor of every tile it issues in a history of ``HOLD_SLOTS`` entries, and ``i_retire`` removes the oldest one. Each entry holds a credit, so the history cannot overflow.

.. list-table::
   :header-rows: 1

   * - Event
     - Source cursor
     - Effect
   * - Mode rise (``i_mode`` above the layer's current mode)
     - Issue cursor
     - Tiles not yet taken are dropped and generated again in the new geometry. A tile taken in the same cycle keeps the old mode.
   * - ``i_rewind``
     - Retire cursor
     - The epoch increments, every tile not yet taken and the history are dropped, and tiles are generated again in the current mode. Sequence numbers continue.
   * - ``i_abort``
     - None
     - Tiles not yet taken are dropped and the layer ends.

In both the rise and the rewind, ``o_tile_valid`` can fall without a handshake. A tile taken in the cycle of a rewind carries the old epoch, so the drain checker discards it. Where ``i_retire`` and ``i_rewind`` arrive in the same cycle, the retire is applied first and the rewind goes to the next oldest tile. A rewind needs at least one tile that has been taken and not retired. Mode falls are ignored inside a layer.

Split bands
~~~~~~~~~~~

When a rise narrows the tiles from N to N/2 channels while the cursor is at pixel p of band [c0, c0 + N), the band is split in two halves. The lower half [c0, c0 + N/2) runs from p to the last pixel, and then the upper half [c0 + N/2, c0 + N) runs from its restart pixel p to the last pixel. Pixels before p were already covered by full-width tiles. The following bands are N/2 wide from pixel 0. A rise from DUAL to TRIPLE keeps the width, changes only the rows per tile, and splits nothing. The tag's ``band_base`` and ``band_width`` describe the tile's own channels, so the upper half's tiles carry c0 + N/2 and N/2.

The restart pixel belongs to the cursor, not to the current mode, and it is saved with both cursors. A second rise inside the lower half must leave it at p. Otherwise the upper half would start at the pixel of the second rise and skip the pixels between. After a rewind, the retire cursor brings back the restart pixel that was valid when its tile was issued, and the regenerated tiles take the upper half from that pixel. Where a rewind lands on a full-width tile and the current mode is narrower, the band is split at that tile's pixel by the same rule. In general, every pending group of a band keeps its own restart pixel in both cursors, and each remaining sub-band starts from its group's restart pixel after any rise or rewind. The array's narrowest tile is N/2 channels, so a band has at most one pending group. The depthwise engine splits down to 8 channels and needs one restart pixel per pending 8-channel group.

For example, take the 3x3, 64-to-64-channel layer with 28x28 outputs in PERF, with 784 pixels and tiles of 32 pixels. A rise to DUAL while tile 5 (pixels 160 to 191) is being fed lets tile 5 finish in PERF and splits band 0 at pixel 192. Channels 0 to 15 then run from pixel 192 in tiles of 32 pixels. A rise to TRIPLE at pixel 480 continues channels 0 to 15 in tiles of 16 pixels, while channels 16 to 31 still start at pixel 192. Band 1 (channels 32 to 63) then runs as two 16-channel bands from pixel 0 in TRIPLE.

End of a layer
~~~~~~~~~~~~~~

``o_issue_done`` rises when the feeder takes the layer's last tile, or after an abort, and stays high until the next start. A rewind after the last tile was taken lowers it again until the regenerated last tile is taken. ``o_idle`` stays low until the layer's last tile has been taken and every issued tile has retired, or until an abort, because a rewind can arrive until then. ``i_retire`` and ``i_rewind`` are ignored while the sequencer is idle, so the tiles of an aborted layer can drain normally. The next layer must not start before the previous layer's tiles have all retired or been discarded.

Drain timing
------------

Every PE has its own shadow register, which is also its stage of the drain chain. On a valid operand with ``last`` the PE loads the finished sum into the shadow and sets its valid bit. In every other cycle the shadow takes the value of the next PE down the chain (row i + 2), and the PE at the far end takes zero with valid low. The chain therefore moves one place towards rows 0 and 1 per cycle, and drain lane (j, p) is the shadow of PE (p, j).

The result of PE (i, j) appears on drain lane (j, i mod 2) exactly 3 + floor(j/2) + 2 * floor(i/2) cycles after the cycle in which the tile's last operand is on the activation lanes of row 0 at the array input. The 3 cycles are the operand, product and accumulate registers. Because each PE finishes one cycle after the PE above it on the chain and its result needs one more cycle per place, the results of one chain leave on every other cycle, in row order, over N - 1 cycles. The copies of an output in DUAL and TRIPLE have the same floor(i/2) and floor(j/2), so they leave in the same cycle on different lanes.

A load never lands on a result still in transit as long as the last operands of two consecutive tiles are at least N cycles apart (32 at full size). The feeder's minimum tile length of 32 cycles meets this. Each PE asserts the rule.

.. list-table:: Drain checker timing, D being the cycle in which PE (0, 0) shows its result
   :header-rows: 1

   * - Event
     - Cycle
   * - Tile start seen (two of PEs (0, 0), (0, 1) and (1, 0) valid)
     - D + 1
   * - Row step k of column pair g compared and written to the hold buffer
     - D + 1 + g + 2k
   * - Row step k readable by post-processing
     - D + N/2 + 2 + 2k
   * - Tile checked, its compare flags complete (filled)
     - D + 3N/2
   * - Verdict on a DUAL or TRIPLE tile whose tag is present
     - D + 3N/2 + 3
   * - First pixel of a PERF tile at the output, post-processing ready and the tag present
     - D + N/2 + 6

The checker finds a tile by a vote of three drain lanes that belong to three different activation chains, so that an upset on one chain can neither start a tile nor hide one. The vote needs two live lanes. The feeder drives the control flags on every activation chain lane of the mode's geometry for every operand, rows at or beyond ``tag.pixels`` included, and leaves only the idle lanes of TRIPLE quads low. PEs (0, 0), (0, 1) and (1, 0) therefore finish in every tile, one-pixel tiles included, and the vote has three live lanes. Any other source of drain results must keep these three lanes live too. With row 1 idle, a one-pixel PERF or DUAL tile would have only two live lanes, one upset could hide it, and its tag would be paired with the next tile's results. Row steps of a tile are taken at fixed offsets from the start, whatever their valid bits.

Each column pair compares its copies as they leave the array, before any register shared between copies. Two results are equal when both valid bits are low, or both are high with equal data. DUAL compares PE (i, 2c) with PE (i, 2c+1). TRIPLE compares the three copies pairwise, counts an output where exactly one pair is equal as corrected, and an output where no pair is equal as mismatched. The compare flags are delayed per column pair so that one row step lines up. The tag can arrive after the results, so the checker cannot yet tell which outputs the tile uses. For every channel it keeps the lowest row with a mismatch (DUAL and TRIPLE separately) and, in TRIPLE, one corrected-vote bit per output, which is 432 bits per slot at full size. When the tile's flags are complete and its tag is present, a three-stage judge (``chw_drain_judge``) masks every row at or above ``tag.pixels`` and every channel at or above ``tag.channels``, then finds the lowest mismatching row, the lowest channel in it, the count of further mismatches in that row, and the corrected votes of the used outputs. Outputs beyond the counts therefore cause no mismatch and no count. In DUAL, pixel 2k is judged before pixel 2k + 1.

The hold buffer keeps every result raw, each in its own SECDED-protected 32-bit word of 39 bits, so the checker needs no tag to store results. The tag may therefore arrive before or after the tile's results, as long as tags and tiles come in the same order. A tile's verdict waits for its tag. TRIPLE outputs are voted bitwise from the three decoded copies when they are read, by one ``chw_drain_vote`` per channel. The read address and enable come straight from registers, because each drives a pin of every hold buffer macro. A read that a stall holds is repeated, and the word of the stalled read stage is kept in a register meanwhile. Hold buffer errors are corrected and counted inside the checker.

The hold buffer is N/4 two-port RAMs (``chw_ram_1r1w``), each holding the eight drain lanes of two column pairs in one word of 312 bits and ``HOLD_SLOTS`` x N/2 words, one per slot and row step. Column pair 2b writes row step k in cycle D + 1 + 2b + 2k and pair 2b + 1 writes the same word one cycle later, so the write mask keeps the half of the other pair. Column pairs of one parity write different row steps in the same cycle and therefore sit in different RAMs. Two tiles must reach the checker at least N cycles apart, or the last write of pair 2b + 1 meets the first write of pair 2b of the next tile. The PE's shadow rule and the feeder's minimum tile length already give this, and the hold buffer asserts it. The copies of one output share a RAM word, which is allowed because they are compared before they are written. The hold buffer is outside the redundancy domain and is covered by its SECDED code.

.. list-table:: Verdicts, taken in tile order
   :header-rows: 1

   * - Case
     - Action
   * - Epoch older than expected after a rewind, or tile held or arriving during an abort
     - Drop the tile, no event
   * - ``parity_error`` set, any mode
     - Mismatch, fault record with row, column and count zero
   * - PERF
     - Retire at once, send pixels as their row steps are written
   * - DUAL or TRIPLE, no mismatch
     - Retire once the whole tile is checked, then send its pixels
   * - DUAL or TRIPLE, mismatch
     - Drop the tile, pulse ``o_fault_valid`` and take the recovery action of the attempt count, expect the next epoch

A mismatch sets the expected epoch to the tile's epoch plus one. Until a tile of that epoch or a later one arrives, tiles of an earlier epoch are dropped. At any other time the checker adopts the epoch of the tile it judges, so an epoch bump by a layer replay needs no signal. ``o_retire`` and ``o_rewind`` never pulse in the same cycle.

A tile's credit returns once its results have all drained and it has been dropped, or once post-processing has accepted its last pixel. For a tile with few pixels the credit can wait for the end of the drain. ``i_abort`` can be a single-cycle pulse or a level. While it is high and for 3N + 8 cycles after it falls, every tile held or received is dropped with its credit, pixels already in the output registers are withdrawn, and no verdict is reported. This covers every result still inside the array when the feeder flushes. After that time a sweep frees each slot still occupied, one per cycle with a credit. Such a slot holds results whose tag the feeder flushed, or a tag whose results never came. The sweep then lines up the slot pointers again. A tile that the feeder flushes before either its tag or its results reach the checker gets no credit from the checker. ``o_idle`` is high when no tile is held, draining or awaiting its tag or results, and no abort or sweep is in progress.

A mismatch or a parity error starts the recovery described in "Mode changes". The hold buffer error counts are kept inside the checker and have no port yet.

Mode changes
------------

The command processor keeps the tile mode of the running layer in one register and drives it on ``o_tile_mode``. At the start of a layer the tile mode is the highest of ``MIN_MODE``, the floor mode and the alert level. While the layer runs, the effective mode also takes in the fault level, and any rise of it above the tile mode is taken in the next cycle. The tile mode never falls inside a layer. A fall of the floor or alert level, and the end of the fault level, apply when the next layer starts.

The alert level is ``ALERT_MODE`` while the synchronized alert is high and for ``ALERT_HOLDOFF`` cycles after it falls. The fault level is set by an escalation from the drain checker and lasts until the next layer starts, including across a layer replay. ``STATUS.EFF_MODE`` shows the effective mode with the fault level of the running layer.

Taking a rise
~~~~~~~~~~~~~

A rise needs no drain and no flush. The sequencer re-tiles from its issue cursor in the cycle in which it sees the higher mode, as described in "Re-tiling and rewind". Tiles that the feeder has already taken keep their own mode. The feeder routes each tile's fetch lanes to chain lanes by the mode in that tile's tag, so the old tile's last operands and the new tile's first operands can follow each other through the chain lanes and skew lines without a gap. The drain checker groups copies by the mode in each tile's tag, so every tile is compared or voted in the mode it was fed in. For this reason the command processor has no separate quiesce, drain, regroup or resume states, and the feeder's skew flush stays unused.

From a rise of ``i_rad_alert`` at the top level, the tile mode rises after 4 cycles: 2 in the synchronizer, 1 for the alert level and 1 for the tile mode. The sequencer regenerates its next tile in the new mode at once, and the feeder takes it at the end of the tile it is feeding, so the first TRIPLE tile follows the alert by at most one tile time and a few cycles. The target is one tile time plus 100 cycles. An alert that comes after the layer's last tile has been issued is taken by the next layer.

Layer replay
~~~~~~~~~~~~

Where ``CTRL.LAYER_REPLAY`` is set in the cycle in which a rise is taken, the command processor restarts the layer instead of letting it continue in mixed modes. It pulses ``o_layer_abort``, waits until the compute units report idle, and pulses ``o_layer_start`` again with the same configuration and the new tile mode. Post-processing clears its pooling state on start, and the drain checker adopts the epoch of the new tiles as they arrive. The restart raises no layer start event, so ``PERF_LAYER_CYCLES`` covers every execution of the layer. This applies to every rise, including an escalation after a second failure. Where the job aborts while the layer waits to restart, the layer ends instead.

Recovery from mismatches
~~~~~~~~~~~~~~~~~~~~~~~~

A tile with a data mismatch in DUAL or TRIPLE, or with ``parity_error`` in any mode, is a failed attempt. The drain checker counts failed attempts at one position, which is the pixel and channel range of the failing tile.

.. list-table::
   :header-rows: 1

   * - Failed attempts at one position
     - Checker outputs
     - Effect
   * - 1
     - ``o_rewind``, ``o_replay``, ``o_fault_valid``
     - The sequencer replays from the failing tile in the current mode
   * - 2
     - As for 1, with ``o_escalate`` and ``o_escalate_mode``
     - The fault level rises one level above the failing tile's mode (PERF to DUAL, DUAL to TRIPLE), and the replay runs in it. A TRIPLE tile stays in TRIPLE and raises no escalation.
   * - 3
     - ``o_uncorrectable``, ``o_fault_valid``, no rewind
     - The command processor aborts the job with status ``MISMATCH``. The checker drops every later tile until the abort.

All these outputs are registered and pulse in the same cycle. The command processor passes ``o_escalate_mode`` to ``o_tile_mode`` without a register in that cycle, so the sequencer applies the higher mode to the rewind that arrives with it.

The checker divides the position into quarters of N/2 pixels by N/2 channels, of which only those holding pixels and channels of the tile exist. A replay in the same mode covers the whole position with one tile. A replay in a narrower mode starts at the failing tile and steps by N/2 pixels or channels, so each of its tiles starts on a quarter. A retired tile clears every quarter that it covers, and the count clears when no quarter is left. A failure of a tile that touches a quarter of the position counts as a further attempt, and any other failure starts a new position at one. The checker tracks one position. Where a tile outside the tracked position fails before all of it has retired, for example inside the lower half of a split band, the earlier count is lost, and a later failure there counts from one again. An abort and a reset also clear the count.

Recovery and vote counts
~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Checker output
     - Meaning
     - Control interface
   * - ``o_vote_corrected``
     - Outputs of a retired TRIPLE tile where the vote masked one copy, for one cycle
     - Added to ``CNT_VOTE_CORR``, and a pulse of ``o_err_correctable`` where non-zero
   * - ``o_replay``
     - One tile replay, with ``o_rewind``
     - ``CNT_REPLAY``
   * - ``o_escalate``
     - One escalation that raises the mode
     - ``CNT_ESCALATE``
   * - ``o_uncorrectable``
     - One uncorrectable tile
     - ``CNT_UNCORR_TILE``, and a pulse of ``o_err_uncorrectable``

Votes of a tile that is dropped are not counted. The fault record of a parity error has row, column and count zero. The register map has no field for the cause.

Memories
--------

Every memory above 4,096 bits sits behind a RAM wrapper, ``chw_ram_sp`` for one port and ``chw_ram_1r1w`` for one read and one write port. Both read one cycle after the request into a registered output, which holds its word until the next read. A read of a word in the cycle it is written returns undefined data, and ``chw_ram_1r1w`` asserts that no user does it. Where ``CHW_ASAP7_MACROS`` is defined, as in synthesis, each wrapper above 4,096 bits is tiled from the platform's macros and padded to whole macros. Otherwise it is a behavioural array. The two-port wrapper takes ``fakeregfile_32x46`` for up to 32 words, ``fakeregfile_64x64`` for up to 64 and ``fakeregfile_128x64`` beyond, tiled in depth, and passes its bit write mask through to the macros.

.. list-table:: Memories at full size
   :header-rows: 1

   * - Memory
     - Wrapper instances
     - Words x bits each
     - Macros
   * - Scratchpad banks
     - 16 ``chw_ram_sp``
     - 6,144 x 72
     - 96 ``fakeram7_2048x39``
   * - Drain hold buffer
     - 8 ``chw_ram_1r1w``
     - 64 x 312
     - 40 ``fakeregfile_64x64``
   * - Pooling line buffer
     - 4 ``chw_ram_1r1w``
     - 256 x 128
     - 16 ``fakeregfile_128x64``

The pooling line buffer keeps two rows of 16 bits per column and lane, for up to 256 columns. Lanes are written through the mask, only where they belong to the band. It is split into quarters of eight lanes because a band is split into sub-bands on quarter boundaries, and the last pixel of one sub-band can write the column that the first pixel of the next reads in the same cycle. Each quarter is read and written only for its own lanes, so that this read and write meet in different RAMs.

Fault injection points
----------------------

A test can flip bits in the PE registers below by hierarchical path. Paths are relative to ``chw_top``, for PE (i, j) of the array. The operand hop registers are ``chw_keep_reg`` instances, so that synthesis keeps the copies of one output apart, and their state is the register ``q_r`` inside.

.. list-table::
   :header-rows: 1

   * - Register
     - Path
     - Width
   * - Activation byte hop
     - ``u_array.g_row[i].g_col[j].u_pe.u_act_hop.q_r``
     - 8
   * - Weight byte hop
     - ``u_array.g_row[i].g_col[j].u_pe.u_wgt_hop.q_r``
     - 8
   * - Operand flags hop (``valid``, ``first``, ``last``, ``int4`` from bit 3 to bit 0)
     - ``u_array.g_row[i].g_col[j].u_pe.u_ctrl_hop.q_r``
     - 4
   * - Product
     - ``u_array.g_row[i].g_col[j].u_pe.prod_r``
     - 16
   * - Accumulator
     - ``u_array.g_row[i].g_col[j].u_pe.acc_r``
     - 32

A flipped hop register passes its wrong byte or flag on to every later PE of its chain, so it spoils one copy of several outputs in a row or a column. A flipped ``last`` or ``valid`` flag can also break the drain timing, which the PE's assertion reports.
