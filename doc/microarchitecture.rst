Chindwin-NPU microarchitecture
==============================

The main path of ``chw_top`` runs from the DMA into the scratchpad, then through the tile sequencer, the feeders and their skew lines, the PE array, the drain checker and post-processing, and back into the scratchpad. The dataflow is output-stationary with im2col mapping, after sections 1.2, 2.2 and 2.3 of the article "Systolic array architecture and DNN acceleration: FORTALESA fault-tolerant design analysis". The units share the types of ``rtl/pkg/chw_pkg.sv``, and what you see at the ports and registers is specified in the interface specification.

.. list-table::
   :header-rows: 1

   * - Unit
     - Module
     - Job
   * - Control interface
     - ``chw_ctrl``, ``chw_ctrl_queue``, ``chw_ctrl_count``, ``chw_ctrl_safety``, ``chw_ctrl_repair``
     - AXI4-Lite slave, registers, job and completion queues, interrupts, fault records, counters, alert synchronizer
   * - Command processor
     - ``chw_cmd``, ``chw_cmd_fetch``, ``chw_cmd_decode``, ``chw_cmd_mode``
     - Descriptor fetch and validation, job and layer sequencing, mode state machine, abort
   * - DMA
     - ``chw_dma``, ``chw_dma_rd``, ``chw_dma_wr``, ``chw_dma_burst``, ``chw_dma_funnel``, ``chw_dma_lanes``
     - AXI4 master, descriptor reads, 3-D strided transfers
   * - Scratchpad
     - ``chw_spad``, ``chw_spad_arb``, ``chw_spad_bank``, ``chw_spad_init``, ``chw_spad_scrub``
     - 16 SECDED banks, lane arbitration, partial-write read-modify-write, init sweep, scrub
   * - Tile sequencer
     - ``chw_tileseq``
     - Tile loop, tile tags, cursors, per-row im2col bases, tile spans
   * - Layer control
     - ``chw_layer_ctl``, ``chw_layer_span``
     - Layers in flight, issue credits, epochs and floors, drain checker input select, read-after-write check
   * - Feeders
     - ``chw_feed``, ``chw_feed_layer``, ``chw_feed_act_lane``, ``chw_feed_wgt_lane``, ``chw_feed_buf``, ``chw_feed_port``, ``chw_feed_route``, ``chw_feed_chain``, ``chw_feed_tag``
     - Fetch lanes, padding, INT4 masking, mode routing, chain lanes, skew lines, parity checks
   * - PE array
     - ``chw_array``, ``chw_pe``
     - 32x32 PEs on interleaved chains, shadow accumulators, drain chains
   * - Drain checker
     - ``chw_drain``, ``chw_drain_fill``, ``chw_drain_judge``, ``chw_drain_hold``, ``chw_drain_vote``, ``chw_drain_out``
     - Deskew, compare and vote, hold buffer, retire, credit return, fault events
   * - Post-processing
     - ``chw_post`` and the modules listed under "Post-processing"
     - Bias, requantization, residual, clamp, pooling, writeback
   * - Depthwise engine
     - ``chw_dw``, ``chw_dw_seq``, ``chw_dw_fetch``, ``chw_dw_stream``, ``chw_dw_lane``
     - Depthwise tile loop, line buffer, 32 lanes of 3x3 MACs, drain-format output
   * - Safety unit
     - ``chw_safety``, ``chw_safety_gen``, ``chw_safety_misr``, ``chw_safety_diag``, ``chw_safety_repair``, ``chw_safety_rate``, ``chw_safety_steer``
     - Array self-test, spare-column repair, fault-rate level, scrub schedule
   * - Common
     - ``chw_fifo``, ``chw_skid``, ``chw_keep_reg``, ``chw_sync2``, ``chw_ram_sp``, ``chw_ram_1r1w``, ``chw_secded_enc``, ``chw_secded_dec``
     - FIFO, skid buffer, register kept apart in synthesis, synchronizer, RAM wrappers, SECDED code

Scratchpad lanes
----------------

Every client reaches the scratchpad through lanes with a valid and ready handshake on a ``spad_req_t``. A request holds its value while valid is high and ready is low, and valid never depends on ready. Ready comes from a register, so it never depends on valid or on any lane's request in the same cycle. Each lane has a two-entry buffer in the scratchpad, and ready is high while its second entry is empty, so a lane can hand over one request in every cycle. The bank arbiters see only the oldest buffered request of each lane.

A read returns its ``spad_rsp_t`` on the lane at least ``SPAD_RD_LATENCY`` (7) cycles after the handshake cycle. The latency is exactly 7 when the request finds its lane buffer empty and its bank free, and grows by the cycles it waits for its bank. Requests of one lane are granted in order, so responses on one lane come back in request order. A client matches each response to the oldest read it has outstanding and must not count on a fixed latency. A write has no response.

The word address ``addr`` is a 17-bit word index (byte address bits 19:3). Bank = addr[3:0] ^ addr[7:4] ^ addr[11:8] ^ addr[15:12] and row = addr[16:4]. A row at or above 6,144 is out of range. Such a read returns ``poison`` set and data zero, such a write is dropped, and both raise ``range_error`` in ``o_ecc_event`` exactly ``SPAD_CHECK_LATENCY`` (6) cycles after the bank's grant.

A write with ``mask`` = 0xFF stores the word. A write with another non-zero mask is a read-modify-write that holds its bank from the read to the write. Where that read finds an uncorrectable word, the merged word is stored with the check bits of the merged data XORed with a fixed double-error syndrome, so that it keeps reading as uncorrectable. A read returns corrected data, ``parity`` (bit i is the even parity of byte i of the returned data) and ``poison`` for an uncorrectable word.

Each bank serves one access per cycle, granted round robin among the lanes whose oldest buffered request targets it. The oldest buffered request of a lane waits at most until every other lane has been granted once by its bank, and a partial write ahead of it takes four cycles of the bank, its grant and three cycles of hold. A scrub access is granted only in a cycle in which no lane requests the bank, unless the scrub has waited past its bound (see "Scrub engine"), in which case the bank takes no lane request until the scrub is granted. No lane accepts a request before the init sweep has ended.

A request that has been accepted but not yet granted is invisible to requests of other lanes. Two accesses to one word take effect in the order of their grants, which need not be the order of their handshakes. ``o_pwr_lanes_empty`` is high when no request of the post-processing write lanes waits in its lane buffers. ``o_check_pending`` is a ``spad_clients_t`` with one flag per client group, high while an access of the group waits in its lane buffers or was granted in the last ``SPAD_CHECK_LATENCY`` - 1 cycles. An access's ``range_error`` is therefore in ``o_ecc_event`` by the first cycle in which its group's flag is low. The DMA finishes a transfer only once its ``dma`` flag is low, and post-processing a layer only once its own lanes are empty, so that every later request sees their writes. ``o_pwr_grant`` has one bit per post-processing write lane, high in the cycle in which the bank grants the lane's oldest buffered write. Post-processing counts these grants to find when every write of a tile has taken effect.

``o_ecc_event`` carries one-cycle flags for a corrected read, an uncorrectable read and an out-of-range access in any bank, with one word address: the lowest bank's uncorrectable lane read, else the lowest bank's uncorrectable scrub read, else the lowest out-of-range access, else the lowest corrected word. ``lane_uncorrectable`` is set where a lane read (not the scrub) found the uncorrectable word, and the command processor takes the abort address of a poison read only from such an event, so a scrub that finds another poisoned word in the same window cannot replace it. ``o_ecc_count`` carries, in the same cycle, the number of banks that found a corrected and an uncorrectable word, which the control interface adds to its counters.

Bank pipeline
~~~~~~~~~~~~~

Each bank (``chw_spad_bank``) is a pipeline of five register stages around one single-port RAM of 6,144 words of 72 bits, which the RAM wrapper builds from six ``fakeram7_2048x39`` macros.

.. list-table::
   :header-rows: 1

   * - Stage
     - Registers
     - Work in the stage
   * - 1
     - ``s1_*``
     - Holds the granted access with the check bits of its write data. A read, a full write and the read of a partial write drive the RAM from here.
   * - 2
     - ``s2_*``
     - The RAM returns the word.
   * - 3
     - ``s3_*``
     - Registers the RAM word, then decodes and corrects it, merges the bytes of a partial write, and encodes the merged word.
   * - 4
     - ``s4_*``
     - Holds the write-back of a partial write or scrub as a whole code word, and computes the byte parity of the returned data.
   * - 5
     - ``s5_*``
     - Holds the response and the error event.

The RAM's address, enable and write data come from registers through one select, which takes the init sweep first, then the write-back of stage 4, then the access of stage 1. No encoder lies between a register and a macro pin. The check bits of a full write are computed at the head of each write lane's buffer, in parallel with arbitration, and travel with the request through the crossbar. The check bits of a merged word are computed in stage 3 and XORed there with the poison syndrome when the read found an uncorrectable word. A partial write therefore reaches the RAM three cycles after its read, in the cycle after the bank's hold ends.

The arbiter does not take its hold from the bank. The scratchpad keeps a copy of each bank's three hold stages beside the arbiter, set from the grant of a partial write or scrub whose row is in range, and an assertion checks that the copy is high in exactly the cycles in which the bank's ``o_hold`` is. This keeps the hold path from running from the bank to its arbiter and back to the bank within one cycle.

The init sweep writes zero with a valid check code into one row of every bank per cycle. Each bank keeps its own registered copy of the sweep's valid and row in a ``chw_keep_reg``, so that synthesis keeps the 16 copies apart and no one flip-flop drives the write pins of all 96 macros. The copies run one cycle behind the sweep counter, so the last row is written in the cycle in which ``o_init_done`` rises. A lane request accepted in that cycle is granted one cycle later at the earliest and reaches the RAM a cycle after that, as does the first scrub access, so no access meets the sweep. The bank asserts that the RAM sees at most one access per cycle and that nothing is granted while its copy of the sweep is valid.

Scrub engine
~~~~~~~~~~~~

``chw_spad_scrub`` drives the lowest-priority scrub port of every bank arbiter. The scratchpad takes its schedule on two ports:

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Meaning
   * - ``i_scrub_interval``
     - in, 32 bits
     - Cycles between the starts of two scrub steps, 0 stops the scrub
   * - ``o_scrub_sweep``
     - out
     - One-cycle pulse when the last step of a sweep has ended

A step scrubs one row in each of the 16 banks. One step timer and one row counter serve all banks, and each bank keeps a pending bit for the current step. The timer restarts at each step start, and the next step starts when the timer has reached the interval and every pending bit is clear. The row counter starts at row 0 after reset and wraps after row 6,143, where ``o_scrub_sweep`` pulses as the last pending bit clears. Scrubbing starts once the init sweep has ended.

Each bank has one scrub request register with its row. When the request is free, the bank takes the head of its two-entry queue of corrected-read rows, or the pending step, or nothing. After a queued row it takes the pending step next, so a step waits behind at most one queued word. The bank reports every corrected lane read (not partial writes or scrubs) five cycles after its grant, and the engine appends the row unless it is already in the queue or in the request register. A row that arrives at a full queue is dropped.

A scrub grant enters the bank as a partial write with an empty byte mask, so it is a locked read-modify-write that holds the bank for the three cycles from its read to its write slot. The bank writes the word back only when the decoder found an error, with a fresh code for a corrected word and the poison encoding for an uncorrectable one. Its event reaches ``o_ecc_event`` and ``o_ecc_count`` like that of a lane read, but it has no response.

A request waits while lanes request its bank. After 16 cycles of waiting the engine raises the bank's urgent bit, and the scratchpad masks every lane request to that bank until the scrub is granted. The bank is then free within the three cycles of a partial write already holding it, so a scrub request waits at most 19 cycles. A new request is presented two cycles after the previous grant, and a step can wait behind one queued word, so every bank is granted its step within 42 cycles of the step's start, and the next step can start one cycle later. These figures and the interval rule are those of the interface specification's "Scrub" section.

A reset clears the timer, the pending bits, the queues and the requests, and sets the row counter back, so the next sweep starts at row 0 after the init sweep. A sweep cut by a reset gives no pulse.

Command processor and DMA
-------------------------

The command processor is split into descriptor fetch (``chw_cmd_fetch``, with the decoder ``chw_cmd_decode``), the mode state machine with the tile and effective modes (``chw_cmd_mode``), and the job, transfer and layer sequencing with the abort record (``chw_cmd``). The control interface is split the same way into the AXI4-Lite slave with the register file (``chw_ctrl``), the job, completion and fault record queues (``chw_ctrl_queue``), the event counters with the cycle measurements (``chw_ctrl_count``), the self-test, scrub and fault-rate registers (``chw_ctrl_safety``), and the repair registers with the repair events and the saved floor (``chw_ctrl_repair``). A fault queue entry carries the self-test fields of ``FAULT_PASS`` beside the fault record, zero for a record of a job tile.

The command processor reads descriptors through the DMA's read engine with a ``fetch_req_t`` of a 32-byte aligned address and a beat count. Every requested beat comes back in order, with ``last`` on the final one and ``error`` on beats whose response was not OKAY. Beats are not back-pressured, so the command processor requests only what it has room for.

While a self-test pass holds ``i_job_block`` high and a job waits in the queue, the command processor reads the first descriptors of that job (up to its four descriptor slots) without taking it. The job is taken as usual once ``i_job_block`` falls, and it starts from the slots already filled, so the first layer starts without a descriptor read over the bus. Where the job at the head of the queue changes before the take (a queue flush and a new push), the descriptors read ahead are dropped once their beats have returned, and the new job is read. A read error while reading ahead also drops them, and the job then reads its descriptors again after the take, where the error aborts it in the usual way. ``PERF_JOB_CYCLES`` of a job read ahead counts from its take.

A transfer is an ``xfer_t`` handed over with valid and ready. The DMA runs one transfer at a time and pulses ``o_xfer_done`` once per transfer with an ``xfer_result_t``. ``error`` reports a bus error with the address and response of the first failing burst. ``poison`` reports an uncorrectable scratchpad word read by a store, with the scratchpad byte address in ``addr``. ``o_xfer_done`` comes only once ``i_spad_pending`` (the scratchpad's ``dma`` flag of ``o_check_pending``) is low, so the range errors of the transfer's accesses have reached the command processor by then. While ``i_stop`` is high the DMA issues no new burst. ``o_idle`` is registered. It is high when no burst is outstanding on the bus and either ``i_stop`` is high or no transfer or descriptor fetch is in progress. A transfer paused by ``i_stop`` therefore reads as idle once its bursts have completed, so that the block can be reset after a stop. A fetch whose request was accepted still returns all its beats.

Compute layers
--------------

Compute layers of a job take the layer contexts 0 and 1 in turn. The command processor pulses ``o_layer_start`` with ``o_layer_ctx`` and the decoded ``layer_cfg_t`` on ``o_layer_cfg``, which every unit copies into that context on the pulse. ``o_layer_cfg`` holds the newest layer's settings until the next start. Post-processing pulses ``i_layer_done`` with ``i_layer_done_ctx`` when the last write of the layer's last tile has been granted by its scratchpad bank, two cycles after that grant at the earliest. Layers are written in start order. The command processor ends the layer ``LAYER_END_DELAY`` (4) cycles after ``i_layer_done``, which is ``SPAD_CHECK_LATENCY`` less those two cycles, so the range check of the last write has reported by then. Until its end the written layer is in flight: it keeps its context, a range error names it, and no descriptor that waits for it starts. A restart of the newest layer is dropped once that layer has been written. ``o_layer_end_evt`` pulses with ``i_layer_done``, because ``PERF_LAYER_CYCLES`` ends at the last write. A job completes, normally or after an abort, only while every flag of ``i_check_pending`` is low.

At most two compute layers are in flight: the retiring (older) one and the issuing (newest) one. A layer starts under the following rules, in descriptor order with the transfers.

.. list-table::
   :header-rows: 1

   * - Layers in flight
     - Layer without WAIT
     - Layer with WAIT
   * - none
     - starts
     - starts once no transfer runs
   * - one
     - starts once ``i_issue_done`` is high, in the other context
     - waits
   * - two
     - waits
     - waits

``i_issue_done`` is the issue-done level of the newest layer's engine. It is read from the second cycle after ``o_layer_start`` or ``o_layer_restart``, because before that it can still belong to the layer before. A layer start does not wait for ``i_compute_idle``, which is used only for the end of a job, after an abort and for ``STATUS.IDLE``. While ``i_stop`` is high, ``STATUS.IDLE`` does not wait for the beats of a descriptor read, because the DMA's ``o_idle`` then follows the bus alone and a read that the DMA has taken but not issued owes nothing on the bus. A transfer with WAIT starts once no transfer runs and no layer is in flight.

A layer that starts while another one is in flight takes at least the tile mode in use, so a rewind into the older layer never regenerates a tile in a lower mode. Where its own levels ask for a higher mode, the start waits for the mode state machine: QUIESCE, DRAIN until the feeders are empty, and the start with the new tile mode in the cycle in which DRAIN ends, so that ``o_layer_start``, the new ``o_tile_mode`` and ``o_flush`` come together in the first cycle of REGROUP. No chain lane then changes its routing while it holds operands of the older layer. A tile mode fall is taken only by a layer that starts with nothing in flight.

``o_layer_abort`` cancels both layers on a job abort. It stops tile issue, and tiles already issued run through the array and the drain checker. The command processor frees both contexts and waits until ``i_compute_idle`` is high before it completes the aborted job. The completion record of an uncorrectable tile names the layer of that tile, whose context comes on ``i_escalate_ctx`` with ``i_uncorrectable``.

A poison abort names the layer whose read found the word. Each compute unit raises ``o_poison_ctx``, one bit per context, with ``o_poison`` and holds both until the abort. Every unit drops the responses of the reads that it has in flight at an abort, including one that arrives in the abort cycle, and reports idle only once they have all returned, so neither their poison nor their data reaches the next layer or job. The feeder carries the context of every read from its fetch lane through the read lane's request queue and response tracking, post-processing takes the context that was active in the cycle the response arrived (it switches context only with no read outstanding, so this is the reading layer), and the depthwise fetch keeps the context in the beat record of each read. ``chw_top`` ORs the three into ``i_poison_ctx``, and the command processor names the older busy context among those flagged. An out-of-range access names the oldest layer in flight, because the scratchpad's ``range_error`` carries no context and reaches the command processor before the poisoned response of the read reaches any compute unit's report.

Tiles
-----

A tile is R pixels by W channels, with (R, W) of (32, 32) in PERF, (32, 16) in DUAL and (16, 16) in TRIPLE. The reduction length K is ``KH * KW * C_IN`` for INT8 and ``KH * KW * ceil(C_IN / 2)`` for INT4. The sequencer walks channel bands of width W (outer loop) and pixel blocks of R (inner loop). It issues one ``tile_cmd_t`` and the ``row_base_t`` array per tile.

Row r of a tile is output pixel p = ``pixel_base + r``, at (oy, ox). Its row base holds y = oy * s - ``PAD_TOP``, x = ox * s - ``PAD_LEFT`` and addr = ``IN_BASE + y * IN_ROW_PITCH + x * IN_PITCH`` modulo 2^20. The sequencer computes these by stepping, without a divider or a general multiplier. Rows at or beyond ``tag.pixels`` are not used. ``wgt_addr`` is the weight vector address of the band's first channel. The tag's ``pos`` holds the output position and output address of row 0.

The sequencer holds the constants of two layer contexts, loaded from ``i_cfg`` in the cycle of ``i_start`` into the context that ``i_start_ctx`` names, and never reads ``i_cfg`` afterwards. Three setup cycles follow the start, in which the padding offsets are taken from the input base. One generator walks the tiles of one context at a time and reads that context's constants. Every tile carries its context in ``tag.ctx``, its mode in ``tag.mode`` and the epoch on ``i_epoch`` in the cycle it is taken. Sequence numbers count per context from each start.

Beside each tile the sequencer drives the byte spans that layer control needs for its read-after-write check. ``o_read_lo`` and ``o_read_hi`` span every activation byte the tile can read: from the higher of its lowest row base and ``IN_BASE`` to its highest row base plus (KH - 1) x ``IN_ROW_PITCH`` + (KW - 1) x ``IN_PITCH`` + ``C_IN`` - 1. ``o_write_lo`` and ``o_write_hi`` span its output pixels from the lowest output address to the highest plus the pixel's bytes in the output format (``C_OUT`` for INT8, ``C_OUT`` / 2 rounded up for INT4, 4 x ``C_OUT`` for INT32), less one byte. A span that passes the top of the address space, or a layer whose padded row bases wrap below address zero, reads the whole space. Both spans are registered with the tile in the output register.

The row base of a padded position can lie below ``IN_BASE``, but a padded position reads no byte, and every position inside the input lies at or above ``IN_BASE``. Starting the span there matters because tensors are usually placed one after the other, and a padded layer whose input follows the older layer's output would otherwise hold its first row of tiles until the older layer has been written, and with it the first tile after a mode change. The start holds only where the row addresses have not wrapped. The walker therefore notes a carry past the top of the address space in its row and pixel input addresses (a row step of ``2 x IN_ROW_PITCH`` at or above 2^20 counts as one), and a tile with such a row keeps its lowest row base as the start.

Issue credits
~~~~~~~~~~~~~

One pool of ``HOLD_SLOTS`` credits in layer control (``chw_layer_ctl``) serves the tile sequencer and the depthwise engine. An engine takes a credit in the cycle in which it issues a tile (``o_credit_take``, for the sequencer the cycle in which the feeder takes the tile) and may take one only while its ``i_credit_ok`` is high. The drain checker returns exactly one credit per tile that reaches it, when post-processing has accepted the tile's last pixel or when the checker discards the tile, and the depthwise engine returns the credits of the tiles it cancels on ``o_credit_cancel``. Layer control grants credits to one engine at a time, that of the oldest layer with tiles left to issue, so the two never take in the same cycle.

The pool is refilled to ``HOLD_SLOTS`` only once the compute units are idle after a job start or an abort, never at a layer start, because the older layer can hold credits when the next one starts. The refill restores the credits of tiles that an abort dropped in the feeder before they made a tag. Tiles in flight therefore never exceed the hold buffer slots, which layer control asserts.

A mode rise at the start of a layer behind a layer paced by post-processing (``INT32`` output) meets the credits that the older layer still holds. Where the new layer's first tile has already taken the credit that came back first, DRAIN feeds that tile to its end, and the older layer returns further credits meanwhile. The first tile of the new mode therefore finds a credit when RESUME comes, unless the older layer's interval between returns is longer than the DRAIN, and then it waits less than one such interval, which the alert budget counts as the tile time. The pool keeps no credit in reserve for a mode change, since that would leave every layer three hold buffer slots, and the feeder does not give back a tile it has taken, which would need a second regeneration path. Neither is needed for the bound that the interface states.

Chain lanes and skew
--------------------

The feeder drives 2N activation chain lanes (``o_act[i][p]``, row i, parity p) and 2N weight chain lanes (``o_wgt[j][p]``, column j, parity p). Activation chain (i, p) passes the PEs (i, j) with j mod 2 = p, and weight chain (j, p) passes the PEs (i, j) with i mod 2 = p, one PE per cycle. Both activation lanes of row i are delayed by floor(i/2) cycles and both weight lanes of column j by floor(j/2), so PE (i, j) sees operand n at cycle n + floor(i/2) + floor(j/2) after it enters unskewed. Each chain lane has its own byte register and skew line (``chw_keep_reg``), including lanes that carry the same byte, so that synthesis cannot merge the copies.

The control flags (``valid``, ``first``, ``last``, ``int4``) travel on the activation lanes with their data. A bubble has ``valid`` low on every lane in the same cycle. A PE accumulates only valid operands, starts its sum on ``first``, and on ``last`` moves the finished sum into its shadow register. The ``first`` select follows the accumulator adder, and the ``int4`` select follows the multiplier, whose INT8 product is kept as one net, so that neither flag drives logic in front of the adder or inside the multiplier. During a self-test pass ``i_test`` folds the byte-swapped first product into the upper half of the first sum by exclusive or, also behind the adder, and ``i_clear`` empties every PE in one cycle in the clear step of a pass and when a pass is abandoned ("Array self-test" in the interface specification). Both reach the PEs through registers of their own for each column and row parity (see "Safety unit").

The feeder routes its fetch lanes to the chain lanes by the mode of the tile being fed. In PERF, activation fetch lane i drives both lanes of row i and weight fetch lane j both lanes of column j. DUAL routes the activations in the same way, and weight fetch lane c drives both lanes of columns 2c and 2c + 1. In TRIPLE, activation fetch lane r drives the lanes of rows 2r and 2r + 1 and weight fetch lane c those of columns 2c and 2c + 1, except lanes (2r + 1, 1) and (2c + 1, 1), which pass only the idle PE of each quad and carry zero with ``valid`` low.

Under the unused mode code the route inverts the parity bit of every lane. An upset of the route's mode register (``op_mode_r``) from TRIPLE to that code would otherwise route the activations as in PERF and the weights as in TRIPLE, so that two copies of each output would see the same wrong operand and outvote the third. With the inverted parity the tile fails its parity check and is replayed in its own mode. An upset to another mode code gives the copies of most outputs different operands, so the compare or the vote sees it.

``i_flush`` clears every chain lane register and skew register and the parity alignment behind them. It is sent only in REGROUP, when the lanes hold bubbles alone, so that no upset bit planted in a skew register before the regroup can reach a PE afterwards. ``o_chain_empty`` is registered and is high when the feeder holds no tile, its fetch lanes and read lanes hold no word, and the last operand fed has left the longest skew line. It is low from the cycle after a tile is taken.

The feeder pushes a ``tile_tag_t`` to the drain checker once per tile, after the tile's last operand has passed the lane parity checks, with ``parity_error`` set where any lane found one.

The feeder keeps the derived constants of both layer contexts (``chw_feed_layer``, one per context), computed in about KW + KH + 4 cycles after ``i_start`` from the ``i_cfg`` of that cycle. Each activation fetch lane reads the constants of the context of the tile it walks and loads those of the next tile's context when it moves on, so the next layer's first tile is fetched while the older layer's last tile is fed. A lane is often handed the next tile while it still walks the current one, so every step inside a tile, the wraps of the word and kernel column counts included, reads the constants of the walked tile's context, and only the load of a new tile reads those of the next one. Each lane asserts that its last-word, last-column and last-row flags match the counts of the walked layer. The feed control and the weight lanes read the context of the tile being fed and of the tile waiting, in the same way. ``o_tile_ready`` stays low from a start until both contexts hold their constants, which takes far less than the sequencer needs for its first tile. An operand enters the chain lanes only while ``i_release`` is high.

Drain timing
------------

Every PE has its own shadow register, which is also its stage of the drain chain. On a valid operand with ``last`` the PE loads the finished sum into the shadow and sets its valid bit. In every other cycle the shadow takes the value of the next PE down the chain (row i + 2), and the PE at the far end takes zero with valid low. The array builds the PEs of rows N - 2 and N - 1 with ``DRAIN_TAIL`` set, which drops their drain input, so the constant input leaves no untestable logic in them. The chain therefore moves one place towards rows 0 and 1 per cycle, and drain lane (j, p) is the shadow of PE (p, j).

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

The hold buffer is N/4 two-port RAMs (``chw_ram_1r1w``), each holding the eight drain lanes of two column pairs in one word of 312 bits and ``HOLD_SLOTS`` x N/2 words, one per slot and row step. Column pair 2b writes row step k in cycle D + 1 + 2b + 2k and pair 2b + 1 writes the same word one cycle later, so the write mask keeps the half of the other pair. Both writes take the write address of pair 2b, because the fill holds each pair's address for the cycle after its write, and the spacing rule below keeps the next tile from starting in that cycle. A select between the two pairs' addresses could glitch on the macro's address pins, which the equivalence checker does not accept, and the hold buffer asserts that the two addresses agree whenever pair 2b + 1 writes. Column pairs of one parity write different row steps in the same cycle and therefore sit in different RAMs. Two tiles must reach the checker at least N cycles apart, or the last write of pair 2b + 1 meets the first write of pair 2b of the next tile. The PE's shadow rule and the feeder's minimum tile length already give this, and the hold buffer asserts it. The copies of one output share a RAM word, which is allowed because they are compared before they are written. The hold buffer is outside the redundancy domain and is covered by its SECDED code.

.. list-table:: Verdicts, taken in tile order
   :header-rows: 1

   * - Case
     - Action
   * - Epoch older than expected after a rewind, epoch older than the floor of the tile's context, or tile held or arriving during an abort
     - Drop the tile, no event
   * - ``parity_error`` set, or a map copy disagreement before the verdict (see "Spare column pair"), any mode
     - Mismatch, fault record with row, column and count zero
   * - PERF
     - Retire at once, send pixels as their row steps are written
   * - DUAL or TRIPLE, no mismatch
     - Retire once the whole tile is checked, then send its pixels
   * - DUAL or TRIPLE, mismatch
     - Drop the tile, pulse ``o_fault_valid`` and take the recovery action of the attempt count, expect the next epoch

The checker judges a tile with ``parity_error`` as soon as its tag is present and it is the oldest tile held, without waiting for its results, since no result can change that verdict. Its results are dropped as they drain. A mismatch sets the expected epoch to the tile's epoch plus one. Until a tile of that epoch or a later one arrives, tiles of an earlier epoch are dropped. At any other time the checker adopts the epoch of the tile it judges, so an epoch bump by a layer replay needs no signal. ``o_retire`` and ``o_rewind`` never pulse in the same cycle.

Each layer context also has an epoch floor, ``i_epoch_floor[ctx]``, from layer control (see "Layer overlap"). A tile whose epoch is older than the floor of its ``tag.ctx`` is dropped as in the first row of the table. Epochs compare modulo 2^``EPOCH_W``, and epoch e is older than floor f when (e - f) mod 2^``EPOCH_W`` is at least 2^(``EPOCH_W`` - 1), so the floor must stay less than half the range behind every tile in flight. A rewind raises both floors and a layer restart raises only the restarting context's floor, so a restart drops the restarting layer's tiles and keeps those of the other layer, whatever their epoch rule says. The floors do not change the expected epoch.

``o_retire_ctx``, ``o_rewind_ctx`` and ``o_escalate_ctx`` come from one register and carry the judged tile's ``tag.ctx``. They are valid in the cycle of ``o_retire``, ``o_rewind`` and ``o_escalate``. The fault record takes its layer id from ``i_layer_id[tag.ctx]``.

A tile's credit returns once its results have all drained and it has been dropped, or once post-processing has accepted its last pixel. For a tile with few pixels the credit can wait for the end of the drain. ``i_abort`` can be a single-cycle pulse or a level. While it is high and for 3N + 8 cycles after it falls, every tile held or received is dropped with its credit, pixels already in the output registers are withdrawn, and no verdict is reported. This covers every result still inside the array when the feeder flushes. After that time a sweep frees each slot still occupied, one per cycle with a credit. Such a slot holds results whose tag the feeder flushed, or a tag whose results never came. The sweep then lines up the slot pointers again. A tile that the feeder flushes before either its tag or its results reach the checker gets no credit from the checker. ``o_idle`` is high when no tile is held, draining or awaiting its tag or results, and no abort or sweep is in progress.

A mismatch or a parity error starts the recovery described in "Mode changes". The hold buffer error counts are kept inside the checker and have no port.

``i_clear`` empties the checker in the clear step of a self-test pass and when a pass is abandoned. In the cycle after it every slot, ring pointer, pending verdict, attempt count, row strobe, output stage and verdict register is clear, and an abort window or sweep in progress has ended. Nothing that the checker held produces a credit, retire, rewind or fault event, so ``i_clear`` is only used while the self-test owns the array and the checker. The array must be cleared in the same cycle, because results still on the drain lanes after ``i_clear`` would start a new tile. The hold buffer keeps its words, which later tiles overwrite. ``i_clear`` does not move the expected epoch.

Tiles from the array and the depthwise engine, of either layer, share the spacing rule above, so the results of two tiles reach the checker at least N cycles apart. The capture stage asserts that no two of the three tile-finding lanes are live between two row steps of a draining tile, and the hold buffer asserts that no two column pairs of one RAM write in the same cycle. Between them they catch a tile that follows the previous one by less than N cycles.

Spare column pair
-----------------

The array is built with N rows by N + 2 physical columns. Physical pairs 0 to N/2 - 1 stand where the logical pairs would, and the spare pair N/2 sits at the right edge. The repair map (``repair_map_t``) names at most one physical pair to leave out. Without a skip the spare is the pair left out. Logical pair p uses physical pair p below the pair left out and p + 1 from it on. The feeder, the drain checker and everything beyond them see the logical N x N array only, and the PE module is the same for every pair.

Three sets of multiplexers do the routing, each between two registers and outside the PE.

.. list-table:: Repair multiplexers
   :header-rows: 1

   * - Multiplexer
     - Where
     - Inputs
   * - Activation bypass
     - Activation chain (i, k) at the input of physical pair q >= 1
     - Pair q - 1, or pair q - 2 (the chain head for q = 1) where pair q - 1 is left out. The pair left out takes the chain with ``valid``, ``first`` and ``last`` low.
   * - Weight lane
     - Weight chain (j, m) at the input of physical column j, behind the feeder's skew line
     - Logical lane j below the pair left out, zero for the pair left out, lane j - 2 above it
   * - Drain lane
     - Logical drain lane (c, m) into the checker
     - Physical column c below the pair left out, c + 2 from it on

The bypass saves one hop, so every pair beyond the pair left out sees each operand in the cycle of its logical column. Its weight lane is the skewed lane of that logical column, so the feeder's skew does not change. Drain chains run inside one column and never pass the pair left out, so logical drain lane c keeps the timing of "Drain timing" under every map, and the checker's deskew is the same. The pair left out and an unused spare take zero weights and bubbles, so a stuck register there reaches no logical result.

The map is held in four copies, one for each PE class (row parity, column parity), in ``chw_array_map``. Every multiplexer is steered by the copy of the class of the PEs it feeds, so activation chain (i, k) follows copy (i mod 2, k), and weight and drain chain (j, m) follow copy (m, j mod 2). The copies of one output lie in different classes in DUAL and TRIPLE, so one upset copy or one broken steering path reaches one copy of any output. Each copy is a ``chw_keep_reg`` (``u_map_copy``) and reloads every cycle from the other three where they agree, so a single upset lasts one cycle. Its own load register (``u_map_load``, one per class) holds the agreement of ``i_map_apply`` and ``i_map_grant`` together with ``i_map_new``, and a copy loads the map of its register while the agreement bit is set. The safety unit's apply state and the command processor's grant of an idle array must therefore agree for a cycle before every copy changes, and a new map reaches the copies two cycles after that cycle. Reset clears every copy to no skip.

.. list-table:: Map outputs of ``chw_array``, each from a register
   :header-rows: 1

   * - Port
     - Meaning
   * - ``o_map``
     - The map that at least three copies hold, one cycle after the copies. Without such a majority it keeps its last value.
   * - ``o_map_corrected``
     - One-cycle pulse in the cycle after exactly three copies agreed and the fourth differed
   * - ``o_map_event``
     - One-cycle pulse in the cycle after a pulse of ``o_map_corrected`` that found ``i_judged_live`` low, the corrected event that the control interface counts
   * - ``o_map_error``
     - Set in the cycle after the copies had no majority of three, or after a pulse of ``o_map_corrected`` that found ``i_judged_live`` high, and held until the cycle after the next load

A pulse of ``o_map_corrected`` follows the one cycle in which the wrong copy steered its multiplexers, so it marks every tile that could have had an operand or a result in them. The feeder counts the pulse as a parity error on every chain lane in the cycle of the pulse and on the operands that left the skew lines in the cycle before, so the tiles whose operands were in the skew lines get ``parity_error`` in their tag. The drain checker fails every tile it holds that has not been judged yet, the tile whose tag or first results arrive in the pulse's cycle, and the oldest tile if it is judged in that cycle. Such a tile is treated as in the ``parity_error`` row of the verdict table, in every mode, and is replayed.

A PERF tile is judged before its results are complete, so the checker cannot fail it any more. The checker sets ``o_judged_live`` while it holds a committed tile that has not started to fill, or one that is filling while the fill still has row strobes due, and the top level passes it to the array's ``i_judged_live`` outside self-test passes and depthwise layers. A correction that finds the flag set becomes a map error instead of a corrected event, and the command processor aborts the job.

The map changes only while the array is empty. ``chw_array`` asserts that ``o_map`` changes only when no operand has been valid at the array input or in any PE, no tile has been open at any PE and no result has been on the drain chains for the three cycles before, and the top level asserts that the map changes only two cycles after the compute units were idle with no job running. A tile counts as open at a PE from its first valid operand to its last, or until a clear lands on the PE, because the clear drops the PE's operand flags and product stage. ``chw_array`` also asserts that the first valid operand to reach a PE after a clear is the first operand of a tile, so no part of a cleared tile arrives later. ``chw_array_map`` asserts that the majority moves only after a load.

Each multiplexer adds one 2:1 or 3:1 level to a hop whose two ends are registers, and the steering comes from a copy register through a small decoder. ``make synth SYNTH_TOP=chw_array`` at N = 32 (1,088 PEs) meets the 600 MHz clock at the slow corner with no endpoint within 167 ps of its limit. Its worst path runs from a map copy through a drain lane multiplexer to an output, with 446 ps of slack.

Pixels to post-processing
-------------------------

The drain checker sends one output pixel per handshake: a ``pix_hdr_t`` with the tag, the tile row ``index`` and ``tile_last`` on the tile's final pixel, and one accumulator per channel lane of the band. Pixels of a tile come in increasing row order, only rows below ``tag.pixels``, and tiles in issue order. Every tile must have at least one pixel, because the checker's readout moves past a committed slot only when the slot's read ends. The tile sequencer and the depthwise sequencer assert this, and self-test tiles have 16 or 32 pixels. Lanes at or above ``tag.channels`` are don't care. Where two layers are in flight, every tile of the older layer comes before any tile of the newer one, and ``tag.ctx`` names the layer context of each pixel. A restarted layer sends its tiles again from its first tile, whose ``pixel_base`` and ``band_base`` are both zero.

``o_pix_ready`` of post-processing is a register, gated only by the abort. It is high while post-processing's input buffer has a free entry, and it does not depend on the pixel offered or on post-processing's stalls in that cycle. The drain checker holds a pixel and its accumulators stable until it is taken.

Post-processing
---------------

Post-processing takes one pixel per cycle into a pipeline of 19 stages and 32 lanes (bias, requantization, residual add, clamp, pooling) and hands the results to four write lanes. It holds two layer contexts. ``i_start`` with ``i_start_ctx`` copies ``i_cfg`` into that context's register, and ``i_cfg`` is not read in any other cycle. A layer must not be started into a context whose previous layer has not been reported done, and the unit asserts this.

.. list-table:: Layer context ports of ``chw_post``
   :header-rows: 1

   * - Port
     - Direction
     - Meaning
   * - ``i_start``, ``i_start_ctx``, ``i_cfg``
     - in
     - Layer start, its context and its configuration, valid in the start cycle only
   * - ``o_tile_written``, ``o_tile_written_ctx``
     - out
     - One pulse per tile, in tile order, once every write of the tile is granted
   * - ``o_layer_done``, ``o_layer_done_ctx``
     - out
     - Pulse with the written pulse of a tile that has ``tag.layer_last``
   * - ``o_pool_pending_valid[ctx]``, ``o_pool_pending_lo[ctx]``
     - out
     - A pooled layer is open in the context, and the byte address of its first pooled output row not yet written
   * - ``i_wr_grant``
     - in
     - One bit per write lane, high in the cycle the scratchpad grants that lane's oldest buffered write

Pixels enter through a two-entry buffer (``chw_post_input``), whose ready to the drain checker is a register of its own. It is low during reset and while both entries are full, so a stall of the pipeline reaches the drain checker's pipeline enables one cycle later, never in the same cycle. The head pixel's header is kept in a register, because its tag steers the context switch and the parameter slots. The accumulators stay in the entry they were written to and are read through a two-way select by a read pointer, so taking the head pixel drives only the pointers and the header register. The buffer adds one cycle between the drain checker's output register and stage 0, and still passes one pixel per cycle. An abort empties it, and ``o_idle`` is low while it holds a pixel.

Each pixel enters with its band rotated so that channel c sits at position c mod N, and its word address is that of the channel block, the band's first channel rounded down to a multiple of N. The writer puts position p into byte p of the block's words for INT8, nibble p for INT4 and bytes 4p to 4p+3 for INT32. Below 8 positions for INT8, and below 16 for INT4, a block can start inside a word. The low four bits of the block then travel down the pipeline with the pixel, and the writer and the residual reader shift the positions within the word, by the block modulo 8 bytes for INT8 and by half the block modulo 16 for INT4. At N = 16 and N = 32 these bits are constant zero, so the shift folds away.

The pipeline control, the layer state, the context switch, the multiplier's operands and the stage registers are in ``chw_post`` itself, and the rest is placed in sub-modules, listed below. ``chw_post_lane``, ``chw_post_pool`` and ``chw_post_line`` are placed inside ``chw_post_lanes``, and ``chw_post`` places the others.

.. list-table:: Sub-modules of ``chw_post``
   :header-rows: 1

   * - Module
     - Contents
   * - ``chw_post_input``
     - Two-entry input buffer with a registered ready, and the head pixel's header register
   * - ``chw_post_ctx``
     - The two layer contexts, the active context, the held poison flag with its contexts, and the registered format, option, clamp and pooling constants of the active layer
   * - ``chw_post_reader``
     - Reads of the parameter blocks, the residual header and the residual words on the read lanes
   * - ``chw_post_slots``
     - Choice of the parameter block to load into each of the two parameter slots
   * - ``chw_post_mulseq``
     - Sequential multiply-add for the output and residual row steps
   * - ``chw_post_step``
     - Row steps, and the output and residual positions of the head pixel, stepped at each entry
   * - ``chw_post_lanes``
     - The lanes, their pooling windows and the line buffer
   * - ``chw_post_lane``
     - Bias, requantization, residual add and clamp of one lane
   * - ``chw_post_pool``
     - Pooling window of one lane
   * - ``chw_post_line``
     - Pooling line buffer, four RAMs per quarter of the lanes
   * - ``chw_post_tap``
     - Written words and first and last word groups of a pixel, registered one stage ahead of the writer
   * - ``chw_post_writer``
     - Packing of the results into scratchpad words on the write lanes
   * - ``chw_post_track``
     - Tile records and write counts, the written and done pulses, open contexts and pending pooled rows

Writer and stalls
~~~~~~~~~~~~~~~~~

The writer packs a pixel into at most one word per write lane and pushes the words of all lanes in the same cycle, each into that lane's queue of four entries. A raw pixel (``INT32``) has up to four words per group of eight positions and is written one group per cycle, so it stays at the writer until its last group is pushed. Each queue presents its oldest word on the write lane from an output register and keeps it there until the scratchpad takes it.

One enable advances every stage of the pipeline. It is low while either of two registers is set:

* the writer's stall, set for a cycle in which the writer holds a pixel and a lane of its current group has a full queue, or the group is not the pixel's last;
* the hold, set for a cycle in which stage 0 holds a pixel that waits for its residual position to be recomputed or for room in a residual address queue, or in which stage 9 holds a pixel whose residual words have not all arrived.

The writer takes a group when no lane of the group has a full queue and the hold is clear. Both registers are loaded a cycle ahead, from the next values of the stage registers, of the writer's group walk and of every queue count (the count plus its push and minus its pop of the current cycle). The registered stall and hold are therefore exactly those that the counts give in the cycle in which they act, and the queues need no spare entry. No queue count or group flag reaches the enable's fan-out into the lanes within a cycle. A reset or an abort clears both registers, because it also empties the queues and the stages.

Contexts
~~~~~~~~

The pipeline holds the pixels of one context at a time, and every stage reads the settings of that active context. A head pixel whose ``tag.ctx`` differs from the active context, or whose context was started since the pipeline last switched to it, waits until the pipeline, the row-step multiplier and the parameter loader are empty. The pipeline then switches: it forgets its parameter slots, computes the output row step and, for a residual layer, reads the residual header and computes the residual row step, and then takes the pixel. A switch therefore costs the pipeline depth plus the setup steps once per layer. The first tile of a restarted layer, which arrives behind other pixels of the same context, takes a switch too, because its first pixel could otherwise read the line buffer column that the pixel ahead of it writes in the same cycle. The reader stores ``RES_BASE``, ``RES_PITCH`` and ``RES_ROW_PITCH`` with bits 2:0 cleared, so every residual pixel starts on a word and the low bits of these fields have no effect.

Pooling needs no clearing at a layer start. A window is computed only where the output position is at least the window size minus one in both directions, and all its rows and columns come from pixels of the same execution of the layer, which arrive before it in raster order. A layer that starts behind another therefore leaves the other's open rows alone, and a restarted layer reads only what it has written again. Lanes outside a tile's band are never written, so a split band keeps the other lanes' rows.

``o_poison`` is held until the next switch of the pipeline or an abort. ``o_poison_ctx`` is held with it and marks the context that was active when the poisoned residual or parameter word arrived. The reader tags each read with a two-bit generation that an abort advances, and drops every response of an older generation and every response that arrives in the abort cycle itself. Such a response sets no poison and loads no header, parameter or residual word. ``o_idle`` stays low while a read request waits on a lane or a response is due.

Written tiles
~~~~~~~~~~~~~

A tile is written once the scratchpad has granted every write that its pixels caused, pooled rows included. Post-processing counts, per write lane, the words pushed into its writer and the grants on ``i_wr_grant``. A lane keeps its words in order from the writer through the scratchpad's lane buffer. When a tile's last pixel leaves the pipeline, the push counts are recorded as the tile's mark, and the tile is written once every lane's grant count has reached its mark. ``o_tile_written`` then pulses, two cycles after the last grant at the earliest, one tile per cycle in tile order. Up to 8 tiles can be between their last pixel's entry and their written pulse, and a ninth tile's pixels wait. The counts are 5 bits and compare within half their range, which is more than the 7 words that a lane can hold between its push and its grant.

An abort clears the records. The writer then drops the words it has not presented, so the push counts follow the grant counts until the writer and the scratchpad's lane buffers are empty, and no pixel is taken before. No written or done pulse follows an abort.

Pooled rows pending
~~~~~~~~~~~~~~~~~~~

``o_pool_pending_lo[ctx]`` is the byte address of the first pooled output row whose bytes are not all written, and ``o_pool_pending_valid[ctx]`` is high from the start of a pooled layer in that context until its done pulse. Every pending pooled byte lies at or above the address. It is ``OUT_BASE`` at the start and whenever the layer's first tile enters again. While a tile of a band other than the last is written, later bands still have to write every pooled row, so the address returns to ``OUT_BASE``. In the last band (``band_base + band_width`` at least ``C_OUT``), a written tile completes every output row before its last pixel, and its own row when that pixel ends it. Each completed row that ends a pooling window completes one pooled row, and the address steps by ``OUT_ROW_PITCH`` for it, one row per cycle. The address can trail the writes but never passes an unwritten pooled byte.

Layer overlap
-------------

Two compute layers can be in flight: the retiring (older) layer, whose last tiles are still in the feeder, array, depthwise engine, drain checker or post-processing, and the issuing (newest) layer. ``chw_layer_ctl`` in the top holds what the units need to share between them: for each context whether a layer is in flight, its engine, its layer id and its whole-layer byte spans, the one credit pool, the shared epoch with one floor per context, the checker's input select and the read-after-write check. It takes ``o_layer_start``, ``o_layer_ctx``, ``o_layer_cfg``, ``o_layer_restart`` and ``o_layer_abort`` from the command processor and gives it ``i_issue_done``, the issue-done level of the newest layer's engine.

The number of contexts is the package constant ``LAYER_CTXS``, which sizes every per-context register and vector in the units, and a stored or carried context index, ``tag.ctx`` included, has the package type ``ctx_t``. The units order their contexts as older and newer, and the command processor gives them out in turn, so the constant must stay 2.

Tiles enter the drain checker in issue order across the two layers, and every tile of the older layer is issued before any tile of the newer one. Within one engine the engine keeps this order itself. Across the engines the following signals keep it.

.. list-table::
   :header-rows: 1

   * - Signal
     - High while
   * - ``i_may_issue`` of an engine
     - no older layer on the other engine has tiles left to issue. For the tile sequencer behind a depthwise layer, also once the checker's input select has left the depthwise engine, so that the feeder never holds a tile that waits for its release while a mode change waits for the feeder in DRAIN.
   * - ``i_credit_ok`` of an engine
     - the pool holds a credit, the write records have room, and the engine is the one that issues (the older layer's engine until it has issued its last tile, then the newer one's)
   * - ``i_release`` of an engine
     - the drain checker's input select is on that engine
   * - ``o_check_dw`` (input select)
     - on the depthwise engine. It switches to the engine of the oldest layer whose last tile has not yet entered the checker, once the engine it leaves is quiet: the depthwise engine with its ``o_chain_empty`` high for one cycle, the feeder with its ``o_chain_empty`` high for 2N + 8 cycles.

The feeder feeds an operand only with ``i_release`` high, and the depthwise engine starts a tile's stream only with it. The select switches only when the engine it leaves is empty, so release never falls inside a tile.

The two directions wait for different times, because the engines report empty at different points. The depthwise engine's ``o_chain_empty`` rises only after its last result has left its drain lanes (see "Stream, lanes and drain format"), so nothing of it is left to reach the checker. Once the select is on the array, the feeder releases its first operand at the earliest in the same cycle, and the array's first result reaches the checker max(K, 32) + 3 cycles or more after that. The results of the depthwise engine's last tile left before the switch, so the two tiles are more than N cycles apart and the checker's spacing holds. One registered cycle of ``o_chain_empty`` is therefore enough. The feeder's ``o_chain_empty`` rises once its last operand has left the skew lines, while the array's last results are still on their way out of the drain lanes (3N/2 cycles after the last operand at row 0, as "Drain timing" gives). The 2N + 8 cycles after it are a margin that covers that drain and the checker's spacing before the depthwise engine's first result, and the assertions below check it in every run.

``chw_top`` asserts in every run that the engine the select does not name drives no valid drain lane (``a_unselected_array_empty`` and ``a_unselected_dw_empty``), so a switch that came too early and lost a result fails the run. The drain checker's own assertions catch two tiles less than N cycles apart. A layer's last tile counts as entered when its tag, with ``layer_last`` set and an epoch not older than its context's floor, reaches the checker. A floor raise of the context clears that again.

The epoch increments on every rewind, every restart and every depthwise cancel, and engines stamp their tiles with ``o_epoch``. The drain checker drops a tile whose epoch is older than the floor of its context, modulo 2^EPOCH_W (see "Drain timing"), so at most 2^(EPOCH_W - 1) - 1 increments may come between the issue of a tile and its arrival at the checker. A rewind raises both floors to the new epoch, a restart raises the floor of its own context, and a depthwise cancel raises the floor of the newer layer where the cancelling depthwise layer is the older one and the newer one runs on the array. A layer start sets its context's floor to the current epoch. While a self-test pass runs, the top drives both floors half the epoch range behind the newest self-test tag, because self-test tags count their tiles in the epoch field.

A mode change takes effect on the engine of the newest layer. The top gives the command processor that engine's ``o_chain_empty`` as ``i_chain_empty`` and sends ``o_flush`` to that engine only, so DRAIN never waits for the older layer's tiles on the other engine, which finish in their own mode. Where both layers run on one engine, DRAIN waits for both, as they share the chain lanes.

``o_retire`` and ``o_rewind`` of the drain checker go to the engine of the tile's context. A rewind into the older layer restarts the newer layer where it runs on the other engine (``i_restart``), and the sequencer handles a newer layer of its own as described in "Re-tiling and rewind". ``o_layer_restart`` of the command processor goes to the engine of ``o_restart_ctx``, and a depthwise cancel restarts a newer layer on the array.

Read-after-write check
~~~~~~~~~~~~~~~~~~~~~~

Layer control keeps a write record of each issued tile, in issue order: its context and the byte span it will write. The tile sequencer and the depthwise engine give the spans of their own tiles, and a tile of a pooled layer is recorded with an empty span, since the pooled outputs are covered below. A record is retired by ``o_retire`` and freed by post-processing's ``o_tile_written``, one per retired tile in tile order. A rewind drops every record not yet retired, and a restart or cancel drops those of the tiles it cancels, youngest first. The records have room for 2 x ``HOLD_SLOTS`` tiles, and no credit is granted without room.

The whole-layer spans of each context are computed after its start by shift-and-add multipliers over 12 cycles: the output tensor from ``OUT_BASE`` to the last pixel's address plus its bytes, the weights from ``WGT_BASE`` over ``C_OUT`` x ``WGT_PITCH`` bytes and the parameter table over 32 + 16 x ``C_OUT`` bytes. A span past the top of the address space is clamped to it.

A tile of the newer layer is offered only while its engine's ``i_read_ok`` is high. Layer control registers one ``i_read_ok`` for each engine from the tile in that engine's output register, with its own comparators on every record, and clears it where any of these meets a pending write of the older layer:

* the tile's read span and the span of any record of the older layer not yet freed;
* for a pooled older layer, the tile's read span and the span from ``o_pool_pending_lo`` (or ``OUT_BASE`` while ``o_pool_pending_valid`` is low) to the end of its output tensor;
* the newer layer's weight or parameter span and the older layer's output span, or a newer layer with a residual input, whose address is read from the parameter table and so is not known to layer control;
* any case in which the spans of either layer are still being computed.

The older layer's pending writes only shrink while the newer one issues, so a result computed a cycle before the offer is safe. The sequencer offers no tile in the cycle after it loads its output register, which gives the check its cycle. The depthwise engine registers its spans one cycle after the load, and offers no tile in the two cycles after it. Every check ends with ``i_layer_done`` of the older layer. Assertions in layer control check that no tile of the newer layer is taken while its read span meets a pending write record of the older layer.

Depthwise engine
----------------

The depthwise engine ``chw_dw`` computes ``DWCONV`` layers. It has its own tile sequencer (``chw_dw_seq``), a fetch unit on the engine's four scratchpad lanes (``chw_dw_fetch``), a line buffer, a window stream (``chw_dw_stream``) and 32 MAC lanes (``chw_dw_lane``). Its results and tags enter the drain checker in place of the array's, so compare, vote, hold, replay, escalation and post-processing work as for a convolution. The drain checker's retire and rewind pulses of the engine's own tiles come to ``i_retire`` and ``i_rewind``.

Lanes and tiles
~~~~~~~~~~~~~~~

A depthwise tile is a run of up to R output pixels of one output row for W channels.

.. list-table::
   :header-rows: 1

   * - Mode
     - R x W
     - Lanes of channel m
     - Drain lanes of pixel r, channel m
   * - PERF
     - 32 x 32
     - m
     - (column m, parity r mod 2)
   * - DUAL
     - 32 x 16
     - m, m + 16
     - (2m, r mod 2), (2m + 1, r mod 2)
   * - TRIPLE
     - 16 x 8
     - m, m + 8, m + 16
     - (2m, 0), (2m + 1, 0), (2m, 1)

Lane copy k of a channel drives the drain lane of copy k. In TRIPLE, lanes 24 to 31 are idle, and the drain lanes of the geometry's channels 8 to 15 carry zero with ``valid`` high, so that every lane of the mode's geometry is live. The three copies of geometry channel c (8 to 15) take their valid bits from three lanes of three control copies: (2c, 0) from lane 2c, (2c + 1, 0) from lane 2c + 1, and (2c, 1) from the DUAL delay line tap of lane c, which has the same delay. Rows at or beyond ``tag.pixels`` carry zero with ``valid`` high in every mode.

The sequencer walks bands of 32 channels (outer loop) and, inside a band, output pixels in raster order. Each band is four groups of 8 channels, and each group keeps its own restart walker (output position, input and output addresses). A tile takes the lowest group that has pixels left and as many groups as the mode's width covers, from that group's walker. A mode rise therefore needs no split step: the next tile is formed from the issue cursor in the new mode, and the groups not covered keep their restart walkers. A second rise inside a split band leaves the pending groups where they were, so no pixel is skipped or repeated. Tiles formed from a rewound or cancelled cursor are marked cold, so that the fetch unit does not trust the line buffer.

Layer contexts and issue
~~~~~~~~~~~~~~~~~~~~~~~~

The engine holds two layer contexts. ``i_start`` copies the fields of ``i_cfg`` that the sequencer, the fetch unit and the stream need into the registers of context ``i_start_ctx``, and every later step reads them by the ``ctx`` field of its tile's tag. The sequencer issues every tile of the older layer before the first tile of the newer one. A layer's first tile is formed from its context once the older layer's cursor has issued its last tile, and two cycles after its start, when the row offsets of the context are ready.

A tile is issued when the fetch unit takes it. Issue needs ``i_credit_ok``, ``i_may_issue`` and ``i_read_ok`` high and ``i_issue_hold`` low, and it pulses ``o_credit_take``. The tag carries ``i_epoch`` of that cycle and a sequence number that counts from zero in each context. The issue cursor of every issued tile is kept with its context in a history of ``HOLD_SLOTS`` entries, oldest first. ``o_issue_done`` is high once the newest layer has issued its last tile, and a layer's context is free once its last tile has retired.

.. list-table:: Events that move the issue cursor
   :header-rows: 1

   * - Event
     - Cursor
     - Tiles taken back
   * - ``i_rewind``
     - The oldest tile not retired, and the newer layer from its first tile where that tile belongs to the older layer
     - Every tile that waits fetched or is being fetched, with their credits on ``o_credit_cancel``
   * - ``i_restart``
     - The newest layer's first tile, after any tile of the older layer still to issue
     - As for a rewind. The history keeps only the older layer's tiles.
   * - Mode rise (first cycle of ``i_issue_hold``, or ``i_mode`` above the tile mode)
     - The oldest tile taken back, and the newer layer from its first tile where that tile belongs to the older layer
     - Every tile that waits fetched or is being fetched, with their credits on ``o_credit_cancel`` and a pulse on ``o_cancel``
   * - ``i_abort``
     - None. Both contexts are freed.
     - Every tile, with no credit returned

A tile taken back never reaches the drain checker, and the streaming tile always finishes. In the cycle of such an event the fetch unit takes no tile and the stream starts none. The mode of each context starts at ``i_mode`` and rises with it, so tiles issued again after a cancel use the new mode.

For the read-after-write check of layer overlap, the sequencer drives the byte spans of the tile in its output register, registered one cycle after the tile is loaded. Both spans are computed from the tile's first window position and the mode's run R (32 pixels, or 16 in TRIPLE), so a shorter tile at the end of a row gets the spans of a full run. The read span of a run of 32 covers 34 input columns at stride 1 and 65 at stride 2.

.. list-table::
   :header-rows: 1

   * - Span
     - From
     - To
   * - ``o_read_lo``, ``o_read_hi``
     - the higher of ``IN_BASE`` and the address of the tile's first window position (y0, xs), padding positions included, plus its first channel
     - 2 x ``IN_ROW_PITCH`` + ((R - 1) x stride + 2) x ``IN_PITCH`` bytes further, plus 8 bytes for each channel word of the tile, less one byte
   * - ``o_write_lo``, ``o_write_hi``
     - the output address of the tile's first pixel
     - the last byte of the pixel R - 1 pixels further, (R - 1) x ``OUT_PITCH`` plus the pixel's bytes in the output format, less one byte

The read span starts no lower than ``IN_BASE``, as for an array tile. Only a tile whose first window position is padded (y0 or xs below zero) can have its first address below ``IN_BASE``, and the fetch unit reads no word for a padded row or column, so such a tile reads no byte below ``IN_BASE``. Without this start a padded layer whose input follows the older layer's output would hold its first tiles until the older layer had been written. The compare with ``IN_BASE`` is made in the same registered cycle as the span's end, in parallel with its adder. A layer whose padded origin (``IN_BASE`` less the top and left padding offsets) lies below address zero, and a read span that passes the top of the address space, read the whole space. A write span past the top ends there. The extents are derived at the layer start, and the origin check in the first setup cycle.

Line buffer and fetch
~~~~~~~~~~~~~~~~~~~~~

The line buffer (``chw_dw_line``) holds four input rows of up to 256 columns of the band's 32 lanes. Row y is kept in slot y mod 4. Column c of a slot sits in bank c mod 4 at word c / 4, and each bank and slot is a one-port RAM of its own (``chw_ram_bank``, 64 words of 256 bits), so a write of one row of one column needs no mask. A step reads one column (stride 1) or two neighbouring columns (stride 2), which always lie in different banks, and reads only the slots of the streaming tile's rows. Each lane copy has its own bytes in every word.

A bank is read in at most two cycles in a row, which happens only where one tile ends and the next begins. A write that meets a read of its bank and slot waits in that RAM's wait register and is performed in the next cycle without a read of the RAM. Writes of one bank and slot are at least two cycles apart, and four apart inside a tile, so the wait register is always free when the next write comes. A tile is read no earlier than three cycles after the last write of its fetch leaves the fetch unit, by which time every waiting write of it has been performed.

The fetch unit takes one tile at a time and reads only what the line buffer lacks. A tile that continues the previous tile of the same layer in the same output row reads the new columns of the same rows. The first tile of an output row that follows a complete row pass of the same layer, band and mode reads one new row (stride 1) or two (stride 2). Every other tile reads all three rows, and so does the first tile after a layer start. Only rows and columns inside the input are read. A padded row or column reads no word, and the stream puts ``PAD_VALUE`` in its place. A pixel of the band is one to four words, one on each scratchpad lane, so the fetch brings in at most one input pixel of the band per cycle. At stride 2, where each output row needs two new input rows of twice its width, the fetch rather than the stream sets the rate. Weights are read in channel pairs into a staging register when the layer, the band or the channel count changes. Responses are buffered per lane, and a beat is written into the line buffer once its words are all back. The head of the beat order is kept in a register, and both line buffer ports are registered in front of the RAMs, because the tools do not buffer a net that drives many macro pins. The fetch unit registers the write enable, and ``chw_dw_line`` registers the write's address, slot and data, so that the RAMs' wait registers load from registers of their own module. A read and a write therefore reach the RAM one cycle after the stream and the fetch unit decide them. A write waits one cycle where it would meet a read of the same word at the RAM.

Up to two tiles wait fetched or are being fetched. A tile is not taken while its rows would overwrite a slot that a waiting or streaming tile of another row pass still reads, and new weights are not fetched while a tile waits. Where tiles are taken back, the fetch unit empties its queue and beat order in one cycle and drops the responses of reads still in flight, as after an abort.

The fetch unit plans the offered tile one cycle before it takes it: the rows and columns it reads, the line buffer slots it reads and writes, its row pass and whether it needs new weights. The plan is registered, so the fetch unit's ready, and with it the sequencer's credit take and layer control's write record, waits only on the compare of the planned write slots with the slots still to be read. The plan is formed from the tile in the sequencer's output register, which does not change in the two settle cycles after a load. A plan formed in a cycle that takes a tile, clears the queue, flushes or starts a layer is not used, and ready then waits one cycle. Inside a layer the sequencer offers no tile within three cycles of a take, so this costs no cycle there. An assertion checks that every tile taken has the plan that its own fields and the fetch unit's state give in the cycle it is taken. In a cycle that aborts or takes tiles back, the fetch unit takes no tile and the engine holds the sequencer's ready low itself, so the fetch unit's ready does not wait on the abort and drop of that cycle, and no path runs from them through the fetch block and back out.

Stream, lanes and drain format
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The stream starts a tile once its fetch is complete and ``i_release`` is high, and runs one step per cycle (every other cycle in TRIPLE). Step 0 loads the first columns and the weights, and each further step shifts one column (stride 1) or two columns (stride 2) into every lane's window and produces one pixel. Every tile runs 32 pixel steps (16 in TRIPLE), and steps beyond ``tag.pixels`` produce zero. A tile that continues the previous tile of its output row in the same band and mode skips step 0, because the window already holds its first columns and the lanes hold its weights. Tiles therefore leave 32 cycles apart inside a row and 33 cycles apart at a row start, and a row of 56 output pixels takes 65 cycles. An abort clears the stream control and the lane registers ahead of the delay lines.

The stream's step control forks into eight copies, one for each lane quarter and lane parity, and each copy has its own two register stages (``chw_keep_reg``) to the lanes. The copies of one output (lanes m, m + 16 in DUAL and m, m + 8, m + 16 in TRIPLE) sit in different quarters, and lanes 0 and 1, which drive two of the three drain lanes that find a tile, differ in parity. One upset of a produce, mode, step or address bit therefore reaches one copy of an output, and one of the three start lanes.

Each lane registers its window, multiplies the nine taps, adds the three products of each kernel row and then the three row sums. An even pixel waits one cycle for its odd neighbour, and the pair enters a delay line in which each pixel keeps its own valid and mode bits. In PERF and DUAL the two pixels of lane 0 drive two of the three drain lanes that find a tile, so one upset in the delay line reaches at most one of them. The delay line's tap for each mode gives the drain cycle D + 2 * floor(r/2) + floor(c/2) of the array's drain law. D is 10 cycles after the tile's first step. The tag is sent to the drain checker two cycles after the first step.

``o_chain_empty`` is high when no tile is being fetched or waits, the stream has no step in the lanes, and the last result of the streamed tiles has left the drain lanes (N + 8 cycles after the last step leaves the lane pipeline). ``i_issue_hold`` holds tile issue, and ``i_flush`` clears the window and product registers and the line buffer and weight state.

Fault injection points
~~~~~~~~~~~~~~~~~~~~~~

Paths are relative to ``chw_top``, for lane l from 0 to 31 and control copy k from 0 to 7. Lane l takes control copy 2 * floor(l / 8) + (l mod 2). The control copies are ``chw_keep_reg`` instances, and their state is the register ``q_r`` inside.

.. list-table::
   :header-rows: 1

   * - Register
     - Path
     - Width
   * - Window, byte kh * 3 + kw
     - ``g_dw.u_dw.g_lane[l].u_lane.win_r``
     - 72
   * - Weights, byte kh * 3 + kw
     - ``g_dw.u_dw.g_lane[l].u_lane.wgt_r``
     - 72
   * - Products, 16 bits per tap
     - ``g_dw.u_dw.g_lane[l].u_lane.prod_r``
     - 144
   * - Result
     - ``g_dw.u_dw.g_lane[l].u_lane.acc_r``
     - 32
   * - Step control at the RAM port, one ``dw_ctl_t``
     - ``g_dw.u_dw.u_stream.g_ctl_copy[k].u_ctl_read.q_r``
     - 29
   * - Step control at the lanes, one ``dw_ctl_t``
     - ``g_dw.u_dw.u_stream.g_ctl_copy[k].u_ctl_lane.q_r``
     - 29

A flipped window or weight bit spoils the outputs of one lane copy until the register is reloaded, and a flipped product or result bit spoils one output of one copy. A flipped control bit spoils the step of the four lanes of its copy in that cycle, and a flipped step, clear or weight load bit leaves their windows or weights wrong until the next tile that loads them.

Mode changes
------------

The command processor keeps the tile mode that the feeders were last given in one register and drives it on ``o_tile_mode``. The effective mode is the highest of the floor mode, the alert level, ``i_policy_mode`` (the fault level that the safety unit derives from the recent mismatch rate), and the ``MIN_MODE`` and escalation fault level of each layer in flight. At the start of a layer with nothing in flight the tile mode is set to the floor mode, alert level, policy mode and ``MIN_MODE`` of the new layer. While layers are in flight, a rise of the effective mode above the tile mode is taken through the mode state machine below, and ``o_tile_mode`` changes only in its REGROUP state. The tile mode never falls while a layer is in flight.

The alert level is ``ALERT_MODE`` while the synchronized alert is high and for ``ALERT_HOLDOFF`` cycles after it falls. Each layer context has its own escalation fault level. An escalation from the drain checker comes with ``i_escalate_ctx``, the context of the failing tile, and raises that context's level, which lasts until that layer is written, across a layer replay. A layer that started while the level was set keeps its tile mode after the level ends. ``STATUS.EFF_MODE`` shows the effective mode from a register, one cycle after the state machine sees a rise of the floor, alert or policy level, and two cycles after an escalation, whose context level is registered first.

Mode state machine
~~~~~~~~~~~~~~~~~~

The state machine sits in ``chw_cmd_mode`` and is shown on ``o_mode_state`` (``mode_state_e``), which the control interface reads into ``STATUS.MODE_STATE``. It acts on the compute engines through three signals.

.. list-table::
   :header-rows: 1

   * - Signal
     - Direction at ``chw_cmd_mode``
     - Meaning
   * - ``o_issue_hold``
     - out, level
     - While high, the tile sequencer and the depthwise engine's sequencer hand over no new tile. Their tile valid may fall without a handshake.
   * - ``o_flush``
     - out, one-cycle pulse
     - Pulses in the first cycle of REGROUP. The feeder clears every chain lane register, every skew register and its parity alignment, and the depthwise engine clears every register that holds operands of the old mode.
   * - ``i_chain_empty``
     - in, level
     - The AND of the feeder's and the depthwise engine's ``o_chain_empty``. High when no operand of an issued tile is left in the fetch lanes, chain lanes or skew lines, or in the depthwise engine ahead of its accumulators.

.. list-table::
   :header-rows: 1

   * - State
     - ``o_issue_hold``
     - Entered
     - Left
   * - RUN
     - low
     - After reset, from RESUME, and in the cycle after the last layer in flight leaves its run (done, abort)
     - To QUIESCE in the cycle after the effective mode is seen above ``o_tile_mode`` while a layer runs, or after a layer start is seen waiting for a higher tile mode
   * - QUIESCE
     - high
     - From RUN or RESUME
     - To DRAIN after one cycle
   * - DRAIN
     - high
     - From QUIESCE
     - To REGROUP in the cycle after ``i_chain_empty`` is seen high, unless an abort cause or the end of the last layer comes in that cycle. The effective mode of that cycle becomes the new tile mode, or the mode that a layer start asked for since QUIESCE where that is higher, because a depthwise cancel in QUIESCE can take the start's request away until the cancelled tiles are issued again.
   * - REGROUP
     - high
     - From DRAIN, with ``o_tile_mode`` already showing the new mode and ``o_flush`` high in its first cycle
     - To RESUME after one cycle. With ``CTRL.LAYER_REPLAY`` set when DRAIN ends and a rise noted for the layers in flight, REGROUP pulses ``o_layer_restart`` (see "Layer replay").
   * - RESUME
     - low, or high where the effective mode is already above the new tile mode
     - From REGROUP
     - To RUN after one cycle, or to QUIESCE where the effective mode is above the tile mode

``o_issue_hold`` is driven from a register, except that an escalation from the drain checker raises it in its own cycle without a register, so that no tile is handed over in the cycle of the escalation's rewind. A tile handed over in the last cycle of RUN, the cycle in which the rise is first seen, is the last tile of the old mode.

The tile sequencer sees the higher mode in REGROUP and re-tiles from its issue cursor as described in "Re-tiling and rewind". Because the hold is high, no tile has been handed over since QUIESCE, so the issue cursor is exactly the first tile that the old mode did not issue. In RESUME the hold falls and the sequencer hands over its first tile of the new geometry as soon as it has generated it and holds a credit. Tiles of the old mode still in the array finish and are compared or voted in their own mode, because the drain checker reads the mode from each tile's tag.

An escalation after a second failure arrives with a rewind. The sequencer rewinds in the cycle of the escalation in its current mode, while the hold keeps the regenerated tiles back, and in REGROUP it re-tiles from its issue cursor, which is then the rewound tile, in the escalated mode. The replay of the failing position is therefore handed over in the escalated mode only. Tiles of the old epoch still in the feeder are fed during DRAIN and dropped by the drain checker.

The feeder takes a new tile only when no other tile waits in it and the tile being fed has at most ``FEED_LEAD`` (32) operands left, or when no tile is being fed. This keeps the fetch lanes busy across a tile boundary and bounds the work that DRAIN waits for: the rest of the tile being fed and at most one further tile.

Each state is left within a bound. QUIESCE, REGROUP and RESUME last one cycle. Without feed bubbles, DRAIN lasts at most the rest of the tile being fed, 32 operands and one further tile of max(K, 32) cycles, and 22 cycles for the operand register, the skew lines and the empty flag. Feed bubbles lengthen it. The assertions in ``chw_cmd_mode`` allow DRAIN 8 x max(K, 32) + 2,048 cycles of the newest layer, to leave room for feed bubbles.

.. list-table:: Alert latency budget, from a rise of ``i_rad_alert`` at the top level
   :header-rows: 1

   * - Step
     - Cycles
   * - Synchronizer and alert level
     - 3
   * - Rise seen, QUIESCE entered
     - 1
   * - DRAIN, rest of the tile being fed and one tile taken in its last 32 operands
     - at most 32 + one tile time
   * - Operand register, skew lines and empty flag
     - 22
   * - REGROUP and RESUME
     - 2
   * - Generation of the first TRIPLE tile (16 rows) and its output register
     - 18
   * - Total
     - at most one tile time + 78, against a target of one tile time + 100

Layer replay
~~~~~~~~~~~~

Where ``CTRL.LAYER_REPLAY`` is set in the cycle in which DRAIN ends and the sequence has seen a rise for the layers in flight, REGROUP restarts the issuing (newest) layer from its first tile in the new mode. It pulses ``o_layer_restart`` with ``o_restart_ctx`` in its first cycle, together with ``o_flush`` and the new ``o_tile_mode``, and goes to RESUME in the next cycle. Nothing is aborted: the retiring layer's tiles finish in their own mode, and the units drop the restarted layer's tiles by epoch and clear its pooling state only. The restart raises no layer start event, so ``PERF_LAYER_CYCLES`` covers every execution of the layer. This applies to every rise, including an escalation after a second failure, except where DRAIN ends with a layer start waiting for the new mode, which then starts instead.

The rise is noted in ``rise_seen_r``. It is set in any cycle from the one in which RUN or RESUME is left to the end of DRAIN where the mode of the layers in flight (``MODE_FLOOR``, the alert level, the rate level, and the ``MIN_MODE``, fault level and escalation of every busy context) is above the tile mode, and it is cleared on the return to RUN and in REGROUP. The restart is taken from ``rise_seen_r`` or the rise of the last DRAIN cycle. A sequence entered only for a waiting start leaves it clear and restarts nothing. This matters behind a ``DWCONV`` layer, whose cancel in QUIESCE takes the start's request away until the cancelled tiles are issued again. Without the note, DRAIN would end with no start waiting and REGROUP would restart the depthwise layer from its first tile.

A restart that meets the ``i_layer_done`` of its own layer is dropped, since that layer has been written in full.

Layer control sends the restart to the engine of ``o_restart_ctx`` (see "Layer overlap").

Meeting cases
~~~~~~~~~~~~~

The outcome of every event that meets the state machine is given in the interface specification, section "Mode changes". In terms of the signals above, a further rise before DRAIN ends only raises the mode that REGROUP takes. A rise or an escalation seen in REGROUP keeps the hold high through RESUME and starts a new QUIESCE. A rewind in QUIESCE or DRAIN regenerates tiles in the old mode behind the hold, and REGROUP re-tiles them. A rewind in the REGROUP cycle meets the rise in the sequencer, which then regenerates from the rewind target in the new mode. The end of the last layer in flight returns the state to RUN in the next cycle without a REGROUP. Where a layer waits to start in a higher mode and the layer in flight ends during DRAIN, the waiting layer starts in the next cycles with nothing in flight. The abort of a job does the same, so the state is RUN in the cycle in which ``o_layer_abort`` pulses, and DRAIN does not end in a cycle in which an abort cause is seen. ``i_job_block`` from the safety unit stops the command processor from taking a new job and has no effect on the running one. ``o_job_active`` is high from the cycle in which a job is taken up to the cycle in which its completion record is written, and it depends on ``i_job_block`` in the cycle of the take, so ``i_job_block`` must come from a register.

Assertions and cover points
~~~~~~~~~~~~~~~~~~~~~~~~~~~

``chw_cmd_mode`` asserts that each state is left within its bound, that ``o_tile_mode`` changes inside a layer only in REGROUP, that ``i_chain_empty`` is high in REGROUP, and that the hold is high from QUIESCE to the end of REGROUP. The feeder asserts that a flush finds only bubbles in its chain lanes and skew lines, and ``chw_top`` asserts that the sequencer hands over no tile from QUIESCE to the end of REGROUP. ``chw_cmd_mode`` has a cover point for each state and each transition. For layer overlap, ``chw_cmd`` asserts that a layer starts only into a free context and under the start rule above, that contexts alternate, that ``i_layer_done`` names the oldest layer in flight, that a poison report flags only busy contexts, and that a restart names a busy context and comes with no abort or start. ``chw_cmd_mode`` asserts that an overlapped start that changes the tile mode comes only at the end of DRAIN, that the tile mode never falls while a layer is in flight, and that a restart comes only with the flush of REGROUP.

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

All these outputs are registered and pulse in the same cycle. The command processor raises ``o_issue_hold`` in that cycle and takes the escalated mode through the mode state machine, as described in "Mode state machine".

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
   * - ``i_restart``
     - First tile of the ``i_restart_ctx`` layer
     - The layer's history entries are dropped and its tiles are generated again from the first tile. A tile of the older layer that is not yet taken is generated again first.
   * - ``i_abort``
     - None
     - Tiles not yet taken are dropped and both layers end.

Each history entry carries the context of its tile. A rewind re-enters the context of the retire cursor's entry. Where that is the older of two layers in the sequencer, the newer layer is generated again from its first tile once the older one has been generated to its end, because its tiles behind the failing one are dropped by epoch. A restart names the newest layer, whose entries are the youngest in the history, so it moves the history's write pointer back by that layer's entries. Where a restart and a rewind into the same layer meet, the restart wins. A mode rise applies to every layer in flight, re-tiles from the issue cursor, and regenerates the newer layer from its first tile where the issue cursor is still in the older one.

While ``i_issue_hold`` is high, ``o_tile_valid`` is low, and generation, rises and rewinds go on behind it. In the hold, the rise and the rewind, ``o_tile_valid`` can fall without a handshake. A tile taken in the cycle of a rewind carries the old epoch, so the drain checker discards it. Where ``i_retire`` and ``i_rewind`` arrive in the same cycle, the retire is applied first and the rewind goes to the next oldest tile. A rewind needs at least one tile that has been taken and not retired. Mode falls are ignored inside a layer.

Split bands
~~~~~~~~~~~

When a rise narrows the tiles from N to N/2 channels while the cursor is at pixel p of band [c0, c0 + N), the band is split in two halves. The lower half [c0, c0 + N/2) runs from p to the last pixel, and then the upper half [c0 + N/2, c0 + N) runs from its restart pixel p to the last pixel. Pixels before p were already covered by full-width tiles. The following bands are N/2 wide from pixel 0. A rise from DUAL to TRIPLE keeps the width, changes only the rows per tile, and splits nothing. The tag's ``band_base`` and ``band_width`` describe the tile's own channels, so the upper half's tiles carry c0 + N/2 and N/2.

The restart pixel belongs to the cursor, not to the current mode, and it is saved with both cursors. A second rise inside the lower half must leave it at p. Otherwise the upper half would start at the pixel of the second rise and skip the pixels between. After a rewind, the retire cursor brings back the restart pixel that was valid when its tile was issued, and the regenerated tiles take the upper half from that pixel. Where a rewind lands on a full-width tile and the current mode is narrower, the band is split at that tile's pixel by the same rule. In general, every pending group of a band keeps its own restart pixel in both cursors, and each remaining sub-band starts from its group's restart pixel after any rise or rewind. The array's narrowest tile is N/2 channels, so a band has at most one pending group. The depthwise engine splits down to 8 channels and needs one restart pixel per pending 8-channel group.

For example, take the 3x3, 64-to-64-channel layer with 28x28 outputs in PERF, with 784 pixels and tiles of 32 pixels. A rise to DUAL while tile 5 (pixels 160 to 191) is being fed lets tile 5 finish in PERF and splits band 0 at pixel 192. Channels 0 to 15 then run from pixel 192 in tiles of 32 pixels. A rise to TRIPLE at pixel 480 continues channels 0 to 15 in tiles of 16 pixels, while channels 16 to 31 still start at pixel 192. Band 1 (channels 32 to 63) then runs as two 16-channel bands from pixel 0 in TRIPLE.

End of a layer
~~~~~~~~~~~~~~

``o_issue_done`` has one bit per context. A bit rises when the feeder takes the layer's last tile, or after an abort, and stays high until the next start in that context. A rewind into the layer, a rewind into the older layer and a restart lower it again until the regenerated last tile is taken. A context stays in use until its last tile has been taken and every tile of it has retired, and ``o_idle`` is high when neither context is in use. ``i_retire`` and ``i_rewind`` are ignored while the sequencer is idle, so the tiles of an aborted layer can drain normally. A layer must not start into a context that is still in use.

Safety unit
-----------

The safety unit ``chw_safety`` runs the array self-test, derives the fault-rate level and sets the scrub interval. Its registers are held in the control interface, which also writes the fault record of a failed pass and raises ``MODE_FLOOR``. It has six parts, and a seventh module, ``chw_safety_steer``, is placed in ``chw_top`` (see "Hand-over of the array").

.. list-table::
   :header-rows: 1

   * - Module
     - Job
   * - ``chw_safety``
     - Pass requests, job block, pass state machine, issue credits, signature compare, status, scrub interval and sweep count
   * - ``chw_safety_gen``
     - Pattern generators, tile and operand counters, operand history for the skew, chain-lane and tag registers
   * - ``chw_safety_misr``
     - Pixel and verdict signature registers of each sub-pass and of the trial part
   * - ``chw_safety_diag``
     - Pair signature registers and the pairs named by mismatches, compared with their constants
   * - ``chw_safety_repair``
     - Committed and pending maps, trial pair, repair status and events, map loads, report of a failed pass
   * - ``chw_safety_rate``
     - Fault-rate windows and level

Hand-over of the array
~~~~~~~~~~~~~~~~~~~~~~

The array belongs to the self-test only while two registers agree, so that no single upset can hand it over during a job. They are kept apart in synthesis as ``chw_keep_reg`` instances and are reset to zero.

.. list-table:: Registers that hand the array to the self-test (hierarchy below ``chw_top``)
   :header-rows: 1

   * - Register
     - Set
     - Cleared
   * - ``u_safety.u_active.q_r``, pass-active (``o_st_active``)
     - In the cycle after the pass starts from ``PASS_IDLE``, which needs the grant
     - When the pass leaves ``PASS_RESTORE`` or ``PASS_ABANDON``. It is formed again from the pass state in every cycle, so an upset lasts one cycle.
   * - ``u_cmd.u_st_grant.q_r``, grant (``o_st_grant``)
     - While the safety unit requests the array (``o_st_request``), ``o_job_active`` is low and the compute units are idle. Only the first grant of a request needs the idle units. A plain flag remembers that the request was granted, so a grant lost to an upset returns in the next cycle while the pass fills the units.
     - In the cycle after the request falls or ``o_job_active`` rises. It is formed again from the request in every cycle. The repair map loads only while it is set.
   * - ``u_safety.u_clear.q_r``, clear source (``o_st_clear``)
     - For one cycle, in the clear step of the pass and in the cycle after an abandon
     - In the next cycle
   * - ``u_safety.u_repair.u_map_apply.q_r``, map apply (``o_map_apply``)
     - In the cycle after the pass finds the array empty at a map switch and the array does not yet show the map wanted (see "Map switches")
     - In the cycle after the array shows that map. It is formed again in every cycle.

``chw_safety_steer`` in ``chw_top`` holds the agreement stage. Each chain lane has its own select register, set in the cycle after both pass-active and grant are set, which chooses the safety unit's lane (``o_st_act``, ``o_st_wgt``) in place of the feeder's. An upset of one select register therefore changes one lane, which carries one copy of an output in every mode. The drain checker's side (its tag input, abort and clear, and the routing of its outputs) belongs to the self-test by a majority of three registers: pass-active, grant and the ownership's own register ``u_steer.u_owned.q_r``, which follows the majority. Ownership therefore starts only where pass-active and grant agree and ends only once both have fallen, so that an upset of any one of the three neither hands a job's results to the self-test nor sends a pass's results to the job path. While the self-test owns it, the checker's pixels, credits, retires, rewinds, fault events, replays, escalations, uncorrectable tiles and vote counts go to the safety unit only, and the checker's pixel ready comes from it. The sequencers, the command processor, the control interface and post-processing see none of them. The checker's abort input is the layer abort ORed with the safety unit's ``o_st_abort`` while the self-test owns the checker. The checker's clear is a register set from the clear source while pass-active and grant agree, and it also needs both to be set in its own cycle.

``chw_array`` takes pass-active, grant, the preload level ``o_st_test`` and the clear source, and forms ``i_test`` and ``i_clear`` of its PEs in registers of their own, one pair per column and row parity, each set only where pass-active and grant are both set. Each pair drives the 16 PEs of its column and row parity. The copies of an output in DUAL and TRIPLE differ in column or in row parity, so an upset of one such register preloads or clears one copy only. The array's registers and the checker's clear register take the same cycle, so the PEs and the checker are cleared together.

``chw_top`` asserts that no feeder lane carries a valid operand, no feeder tag is sent, no job runs and the checker sends no pixel, credit or verdict to the job path while pass-active or grant is set (``a_no_job_tile_in_selftest``), so a job tile is never fed, accumulated or drained while either is set. The assertion fails by design when either register is upset during a job.

A pass starts only while the grant is set, and the command processor sets it only while its ``o_job_active`` is low. It takes no job from the queue while the grant is set. The safety unit requests the array only while the compute units report idle, so the feeder, the array and the checker hold nothing of a job. The request stays high until the pass hands the array back. ``o_job_block`` goes to ``chw_cmd`` and is high while a pass runs. With the alert level low it is also high from a request (a start write, the periodic timer or a pass run again after an abandon) until the pass starts. With the level high a request leaves it low, and a pass starts only where ``i_job_queued`` is low as well. The safety unit forms the alert level from the synchronized alert and ``ALERT_HOLDOFF`` by the same rule as ``chw_cmd``, so both see it rise and fall in the same cycle. It keeps a hold-off counter of its own, and the two counters are not compared. The control interface drives ``o_job_queued`` high while its job queue holds a job, whether or not the completion queue lets the job be offered.

The periodic timer counts from the end of a pass and stops at all ones rather than wrapping. It requests a pass once it has reached ``SELFTEST_INTERVAL``, but never at an interval of 0, where the job block would rise in the cycle in which the grant falls and leave ``chw_cmd`` no cycle in which to take a job. At an interval of 1 the second cycle after a pass has neither, so a job that ``chw_cmd`` is ready to take runs before the next pass.

A rise of the alert level, or ``i_job_queued`` with the level high, in any running state takes the pass to ``PASS_ABANDON``. A running pass that finds the grant or its own pass-active register low does the same, because either means that an upset took the array from the pass for a cycle, and the pass then runs again instead of failing. No tile starts in the cycle of the abandon, since its tag would leave the generator after the pass has stopped. In the next cycle the clear source is set, and one cycle later the agreement stage clears every PE (``i_clear``) and the drain checker, while the safety unit clears its generator's lanes and history. The checker is empty two cycles later. The pass leaves ``PASS_ABANDON`` once the checker reports idle, at least five cycles after the abandon, and hands the array back. The request stays set in ``again_r`` until the alert level is low.

.. list-table:: Pass states
   :header-rows: 1

   * - State
     - Action
     - Next
   * - ``PASS_IDLE``
     - Wait for a request with no job and idle compute units
     - ``PASS_FLUSH_IN``
   * - ``PASS_FLUSH_IN``
     - Pulse the checker's abort in the first cycle, then wait four cycles and for the checker to report idle, and load the map of the pass
     - ``PASS_FEED``
   * - ``PASS_FEED``
     - Feed the tiles, each with an issue credit
     - ``PASS_SWITCH`` when tile 11 is fed, ``PASS_CLEAR`` when tile 15 is fed and the clear step has not run, ``PASS_FINISH`` when every tile is fed
   * - ``PASS_SWITCH``
     - Wait for every verdict, every credit and an idle checker, then load the trial map where the pass runs a trial part
     - ``PASS_FEED``
   * - ``PASS_CLEAR``
     - Wait for every verdict, every credit and an idle checker, load the map of the pass again, feed the clear tile, pulse the clear, then wait four cycles and for the checker to report idle
     - ``PASS_FEED``
   * - ``PASS_FINISH``
     - Wait for every verdict, every credit and an idle checker
     - ``PASS_FLUSH_OUT``
   * - ``PASS_FLUSH_OUT``
     - Pulse the checker's abort in the first cycle, then wait four cycles and for the checker to report idle
     - ``PASS_REPORT``
   * - ``PASS_REPORT``
     - Compare the signatures, update the status and the repair state, pulse the failure report
     - ``PASS_RESTORE``
   * - ``PASS_RESTORE``
     - Load the map in use where the array holds another one
     - ``PASS_IDLE``
   * - ``PASS_ABANDON``
     - Entered from any of the six running states on an abandon. Clear the array, the generator and the checker in the first cycle, then wait four cycles and for the checker to report idle, load the map in use, and mark the status abandoned
     - ``PASS_IDLE``

From ``PASS_FLUSH_IN``, ``PASS_FEED``, ``PASS_SWITCH``, ``PASS_CLEAR`` and ``PASS_FINISH`` the pass goes to ``PASS_FLUSH_OUT`` on the time-out given in "Failures and time-out". The end flush then takes the checker's 3N + 8 cycles and a few more, which the bound of a pass leaves room for, and an assertion checks the bound.

Map switches
~~~~~~~~~~~~

The safety unit keeps the committed map and any pending change (``chw_safety_repair``), each with parity, and it asks the array for a map at four points of a pass, each at which the array, the checker and the generator's lanes are empty. The array loads the map named by ``o_map_new`` while ``o_map_apply`` and the command processor's grant are both set, and the pass waits until the array's ``i_map`` shows it. The apply register is formed again in every cycle from the wish to load, so an upset of it lasts one cycle and cannot load a map while a tile is in the array, because the grant is low during jobs.

.. list-table:: Maps of a pass
   :header-rows: 1

   * - Point
     - Map loaded
   * - ``PASS_FLUSH_IN``, after the start flush
     - The pending map in a confirm pass, otherwise the map in use
   * - ``PASS_SWITCH``, after tiles 0 to 11 have their verdicts
     - The trial map, which skips pair t, where the pass runs a trial part, otherwise no change
   * - ``PASS_CLEAR``, before the clear tile
     - The map of ``PASS_FLUSH_IN`` again
   * - ``PASS_RESTORE`` after the report, and ``PASS_ABANDON`` two cycles after the clear has landed
     - The committed map as the report or the abandon has left it

A pass runs a trial part where, at its start, no change is pending, no map is in use and the spare is not marked bad. A confirm pass is any pass that starts with a change pending. Where the copies report a map error, the map is loaded again even where ``i_map`` equals it, because the copies' majority cannot be trusted. A pass that times out or meets a stray result voids its pair results, so it names no pair and makes no change.

Between passes the unit compares the array's ``i_map`` with the committed map. Where they differ, or the array reports a map error, it blocks new jobs and, once no job runs and the compute units are idle, asks for the array whatever the alert level and enters ``PASS_RESTORE`` without a pass. The apply register rises with the request, so the copies load in the first cycle of the grant, and the array is handed back once ``i_map`` shows the committed map. The command processor aborts a running job on the map error level, so the restore step follows the abort. A pass that runs is abandoned on a map error or a map copy correction, and its ``PASS_ABANDON`` loads the committed map in the same way. The array and the checker take a clear only while pass-active and the grant agree, so where the abandon's clear met a lost grant, ``clear_owed_r`` holds it, and the clear is sent again in the first cycle in which the grant is back. The map loads after that clear, because the copies may change only with the array empty.

``REPAIR_STATUS.CONFIRMING`` is also set in the cycle in which a confirm pass takes the array, so the control interface refuses a map write from that cycle on.

The trial part is judged by the lowest failing physical pair under the trial map. Where the regular part passed and that pair lies above t, the spare is marked bad. Where it lies below t, or the trial part failed with no failing pair, the pass fails and the trial pairs take the place of the regular pairs in the diagnosis and in ``REPAIR_FAIL_MAP``. The decision is one register stage behind the lowest-pair search, which is settled long before ``PASS_REPORT``.

The repair state follows the table below. Every change of the committed map happens in ``PASS_REPORT`` or on a parity error, and the array takes it in ``PASS_RESTORE``.

.. list-table:: Repair state changes
   :header-rows: 1

   * - Event
     - Change
   * - Pass start with a change pending
     - The pass is a confirm pass, which runs under the pending map
   * - Report of a confirm pass whose regular part passed
     - The pending map becomes the committed map, with source NONE where it skips no pair, the change is cleared, and commit and correctable events pulse in one cycle, with ``commit_auto`` for an automatic change
   * - Report of a confirm pass that failed, or of one whose change was dropped
     - The committed map stays, ``FAILED`` is set and the change is cleared
   * - Abandon of a confirm pass
     - The committed map stays, and the change stays pending
   * - Report of a failed pass with ``AUTO`` set, no map in use, no change pending and neither ``SPARE_BAD`` nor ``FAILED`` set, where a pair was found
     - A change that skips the diagnosed pair, from automatic repair
   * - Report where only the trial part failed, its lowest failing pair above t
     - ``SPARE_BAD`` is set and a correctable event pulses
   * - Software map write outside a confirm pass and its start cycle, with a legal pair
     - A software change, which replaces the pending one. A map that skips pair N/2 is stored as no map. A write in the report cycle takes effect after the outcome.
   * - Parity error of the pending map, checked in every cycle
     - The change is dropped and ``DROPPED`` is set
   * - Parity error of the committed map, checked in every cycle
     - The committed map becomes no map, ``FAILED`` and ``DROPPED`` are set, and fail and uncorrectable events pulse. The restore step then loads no map.

A change that is pending raises ``o_policy_mode`` to TRIPLE (DUAL without TRIPLE) and asks for a pass in the same way as a write of ``START``, so that a confirm pass is scheduled by the rules of a requested pass.

Pattern and signature hardware
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The generator keeps the last N/2 - 1 unskewed operands, each with its generator states, flags, mode and data indices, and drives the lanes of row i and column j from the operand floor(i/2) and floor(j/2) cycles old. Each lane's byte is a fixed selection of generator bits, so the lane logic is a small multiplexer on the copy's data index. Every lane and the tag leave through registers.

A pixel steps a signature register 33 times. The steps are linear, so the signature logic sums four groups of words from a zero state in the cycle in which the pixel arrives and, in the next cycle, moves the sub-pass register on by 33 steps and adds the groups, each moved on by the steps of the words after it. A verdict steps its register once or twice in one cycle.

Array self-test
---------------

The safety unit tests the PE array and the drain checker between jobs. A pass drives its own operands into the array's chain-lane inputs, in place of the feeder's lanes, and its own tags into the drain checker, in place of the feeder's tags. It then compacts what the drain checker reports into signatures and compares them with constants computed by the reference model. Everything that the signatures depend on is defined below at the array's chain-lane inputs and at the drain checker's outputs, so that you can compute them from the PE arithmetic ("Chain lanes and skew" and "Drain timing") and the drain checker's rules ("Drain timing", "Mode changes") alone. The signatures do not depend on cycle timing.

The definitions hold for the full-size array (N = 32). Registers, start conditions and reporting are specified in the interface specification.

Pass sequence
~~~~~~~~~~~~~

A pass has seven phases.

#. Start flush. The safety unit pulses the drain checker's abort for one cycle and waits until the checker reports idle. This drops nothing, because the array and the checker are idle when a pass starts, but it leaves the checker with no rewind pending and no tracked failure position.
#. Tiles 0 to 11. The safety unit feeds the first 12 tiles of sub-pass 0 with the preload off.
#. Trial switch. When tiles 0 to 11 have their verdicts, every credit has returned and the checker reports idle, the safety unit loads the trial map where the pass runs a trial part.
#. Tiles 12 to 15, the trial part. The safety unit feeds the last four tiles of sub-pass 0, preload off. They are scored apart from the rest of the pass, the regular part.
#. Clear step. When tiles 0 to 15 have their verdicts, every credit has returned and the checker reports idle, the safety unit loads the map of the regular part again, feeds the clear tile and clears the array and the checker while it is in flight (see "Clear step"). It then waits four cycles and until the checker reports idle.
#. Tiles 16 to 95. The safety unit feeds the remaining tiles with the preload on. Tiles t = 0 to 95 form six sub-passes of 16 tiles each, and sub-pass s holds tiles 16s to 16s + 15. The tiles follow each other without a regroup, because the checker takes the mode of each tile from its tag.
#. End flush. When every tile has a verdict, every committed tile has sent all its pixels and every credit has returned, the safety unit pulses the checker's abort again and waits until the checker reports idle. This clears the failure position that the mismatching sub-passes leave tracked, so that the first job after a pass starts with a fresh attempt count.

.. list-table:: Sub-passes
   :header-rows: 1

   * - Sub-pass s
     - Tiles t
     - Mode
     - Copy data
   * - 0
     - 0 to 15
     - PERF
     - One copy
   * - 1
     - 16 to 31
     - DUAL
     - Both copies equal
   * - 2
     - 32 to 47
     - DUAL
     - The two copies differ
   * - 3
     - 48 to 63
     - TRIPLE
     - All three copies equal
   * - 4
     - 64 to 79
     - TRIPLE
     - One copy differs
   * - 5
     - 80 to 95
     - TRIPLE
     - All three copies differ

In a build without TRIPLE, a pass runs sub-passes 0 to 2 (tiles 0 to 47) only. The clear step runs in both builds, between tiles 15 and 16.

.. list-table:: Preload and clear over a pass
   :header-rows: 1

   * - Part
     - ``i_test``
     - ``i_clear``
   * - Tiles 0 to 15 (sub-pass 0)
     - Low
     - Low
   * - Clear tile
     - Low
     - One pulse, 40 cycles after the clear tile's first slot
   * - Tiles 16 to 95 (sub-passes 1 to 5)
     - High
     - Low

Tiles and tags
~~~~~~~~~~~~~~

Every tile has a reduction length of K = 32 operands, numbered n = 0 to 31, fed in 33 slots (see "Flags and timing"). The tag of tile t holds the fields below. The safety unit presents the tag to the drain checker in the cycle in which the tile's first operand is on the activation lanes of row 0.

.. list-table:: Tag of tile t
   :header-rows: 1

   * - Field
     - Value
   * - ``epoch``
     - t mod 16
   * - ``seq``
     - t
   * - ``mode``
     - The mode of the tile's sub-pass
   * - ``band_base``
     - 0
   * - ``band_width``, ``channels``
     - 32 in PERF, 16 in DUAL and TRIPLE
   * - ``pixels``
     - 32 in PERF and DUAL, 16 in TRIPLE
   * - ``pixel_base``
     - 64t
   * - ``pos`` (``oy``, ``ox``, ``out_addr``)
     - 0
   * - ``layer_last``, ``parity_error``
     - 0

Because every tile carries the next epoch, a tile that follows a mismatching tile has the epoch that the checker expects and is judged, never dropped. Because the pixel bases are 64 apart, no tile falls inside the tracked position of an earlier failure. Every mismatch is therefore a first failed attempt, so it causes a replay request and no escalation or uncorrectable outcome. The safety unit ignores the rewinds and replays that result.

Pattern generators
~~~~~~~~~~~~~~~~~~

Two 32-bit generators, A for activations and B for weights, step once per operand. Both use the step function

  step(x, d) = ((x << 1) mod 2^32) XOR (x[31] ? 0x00400007 : 0) XOR d

with d = 0, which is multiplication by x modulo the primitive polynomial x^32 + x^22 + x^2 + x + 1. Operand g of the pass uses the states A_g and B_g, where g counts every operand fed from g = 0, the clear tile's included: operand n of tile t is g = 32t + n for t = 0 to 15 and g = 32(t + 1) + n for t = 16 to 95, and operand n of the clear tile is g = 512 + n. The states are A_0 = 0x1C3A5F27, B_0 = 0x8B6D0E93, A_(g+1) = step(A_g, 0) and B_(g+1) = step(B_g, 0). Bubble cycles do not step the generators.

From these states, operand g defines an activation byte for pixel x and data index k, and a weight byte for channel y and data index k:

* a(x, k) = rotr(A_g, (x + 11k) mod 32)[7:0], so that bit b of the byte is bit (x + 11k + b) mod 32 of A_g;
* w(y, k) = rotr(B_g, (y + 11k) mod 32)[7:0], so that bit b of the byte is bit (y + 11k + b) mod 32 of B_g.

Bytes are signed INT8 values in the products.

Chain-lane assignment
~~~~~~~~~~~~~~~~~~~~~

Activation lane (i, p) is row i, parity p of the array input, and weight lane (j, p) is column j, parity p, as in "Chain lanes and skew". In each mode a lane belongs to one copy k of the outputs, or is idle. The copy's data index D(k) then selects its bytes.

.. list-table:: Lane to copy, pixel and channel
   :header-rows: 1

   * - Mode
     - Activation lane (i, p)
     - Weight lane (j, p)
   * - PERF
     - Copy 0, pixel i
     - Copy 0, channel j
   * - DUAL
     - Copy p, pixel i
     - Copy j mod 2, channel floor(j/2)
   * - TRIPLE
     - Idle where i is odd and p = 1. Otherwise pixel floor(i/2), and copy 2 where i is odd, else copy p.
     - Idle where j is odd and p = 1. Otherwise channel floor(j/2), and copy 2 where p = 1, else copy j mod 2.

.. list-table:: Data index of copy k
   :header-rows: 1

   * - Sub-pass
     - D(k)
   * - 0, 1, 3
     - 0 for every copy
   * - 2, 5
     - k
   * - 4
     - 1 for copy u mod 3 and 0 for the other copies, where u = t - 64 is the tile's index in the sub-pass

For operand g of tile t, an activation lane of pixel x and copy k carries a(x, D(k)), and a weight lane of channel y and copy k carries w(y, D(k)). An idle lane carries zero.

Flags and timing
~~~~~~~~~~~~~~~~

A tile occupies 33 slots, numbered m = 0 to 32. Slots 0 to 15 carry operands n = 0 to 15, slot 16 is the hold slot, and slots 17 to 32 carry operands n = 16 to 31. Every activation lane that is not idle carries ``valid`` = 1, ``first`` = 1 for n = 0 only, ``last`` = 1 for n = 31 only and ``int4`` = t mod 2 with each operand of tile t, so the odd-numbered tiles of every sub-pass are INT4 tiles. The last operand, n = 31, is a corner pair in place of the generator bytes: every lane that is not idle carries activation byte A_c and weight byte W_c of the table below, with c = t mod 8, so the even (INT8) tiles reach -128 x -128, both mixed-sign extremes and 127 x 127, and the odd (INT4) tiles the same nibble corners. In a build without the INT4 path, every tile carries ``int4`` = 0. In the hold slot every lane carries the bytes of operand n = 16, and every activation lane that is not idle carries ``valid`` = 0, ``first`` = 1, ``last`` = 1 and the tile's ``int4``. A PE must neither accumulate this product nor load its shadow, so a stuck accumulator enable or shadow load shows. Because of the hold slot, no unit other than the PEs may read the chain lanes during a pass. Idle activation lanes carry every flag low and idle lanes carry zero in every slot. The skew is the array's own: where slot m of tile t enters unskewed in cycle c_t + m, the activation lanes of row i carry it in cycle c_t + m + floor(i/2) and the weight lanes of column j in cycle c_t + m + floor(j/2). In every other cycle a lane carries zero with every flag low.

.. list-table:: Corner pair of the last operand
   :header-rows: 1

   * - c = t mod 8
     - 0
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
   * - A_c
     - 0x80
     - 0x88
     - 0x80
     - 0x87
     - 0x7F
     - 0x78
     - 0x7F
     - 0x77
   * - W_c
     - 0x80
     - 0x88
     - 0x7F
     - 0x78
     - 0x80
     - 0x87
     - 0x7F
     - 0x77

The 33 slots of one tile enter in consecutive cycles, and the generators step on the 32 operand slots only. A tile starts only while the safety unit holds an issue credit. It holds ``HOLD_SLOTS`` credits at the start of the pass, spends one per tile and regains one per credit returned by the checker. Tiles are otherwise fed back to back, so c_(t+1) >= c_t + 33, and any gap between them is bubble cycles. With p_n the product of act(i, j mod 2) and wgt(j, i mod 2) of operand n of tile t, the PE at (i, j) therefore ends tile t with the signed 32-bit value

  acc = (p_0 XOR {p_0[7:0], p_0[15:8], 16'h0000}) + p_1 + ... + p_31 (modulo 2^32),

where each p_n is sign-extended to 32 bits and p_0 is taken as a 16-bit two's complement value inside the braces. The exclusive or is the preload of the pass (``i_test``, "Array self-test" in the interface specification). It is absent in sub-pass 0 (t < 16), whose tiles start from p_0 alone, so that a preload stuck on shows too. ``i_test`` rises at the PEs in the cycle after tile 16's first slot is on the activation lanes of row 0, which is before any PE sums that tile's first product and long after the clear step. With ``int4`` = 0 the product of bytes a and w is the signed INT8 product a x w. With ``int4`` = 1 it is a[3:0] x w[3:0] + a[7:4] x w[7:4], each nibble being a signed 4-bit value. A PE on an idle activation lane accumulates nothing and drains no valid result. The drain checker compares, votes and reports them as "Drain timing" describes. The checker's pixel ready is held high during a pass.

Clear step
~~~~~~~~~~

The clear tile is fed once tiles 0 to 15 have all their verdicts, every credit has returned and the checker reports idle. It is fed like a tile of sub-pass 0 in 33 slots: mode PERF, ``int4`` = 0 in every build, the flags of "Flags and timing", the bytes a(i, 0) and w(j, 0) of its operands g = 512 to 543 on activation lane (i, p) and weight lane (j, p), and the corner pair c = 0 (A_0 = W_0 = 0x80) as its last operand. It spends no issue credit and has no tag, so the checker never judges it.

With c_C the cycle in which the clear tile's slot 0 is on the activation lanes of row 0, ``i_clear`` is high at every PE and the drain checker's clear is high in cycle c_C + 40. In that cycle the far rows and columns still hold the tile's operands and flags in their chains, product stages hold valid products, the PEs of the first rows have loaded their results into the drain chains, and the checker has seen the tile start and holds its first row steps. At the end of that cycle the safety unit also clears its generator's lanes and skew history, so that none of the tile's remaining operands enters the array. The generator states keep the 32 steps of the clear tile. The safety unit then waits four cycles and until the checker reports idle, and feeds tile 16.

In a fault-free pass the clear tile therefore sends no pixel, no verdict and no credit, and steps no signature register. A result that survives the clear on one of the checker's tile-finding lanes starts a tile there that takes the tag of tile 16, which changes the pixels and verdicts that follow. A surviving operand flag that carries ``last`` loads a result into a drain chain, with the same effect.

Signature registers
~~~~~~~~~~~~~~~~~~~

Each sub-pass s has two 32-bit multiple-input signature registers (MISRs): a pixel MISR P_s and a verdict MISR V_s. All twelve start at 0xFFFFFFFF at the start of the pass. Each takes words with the same step function as the generators, m := step(m, word), one word after another in the order given below.

Each pixel that the drain checker sends (``o_pix_valid`` with ready) steps P_s of s = floor(``seq`` / 16) of its tag 33 times:

#. the header word {``seq[15:0]``, ``epoch[3:0]``, 2'b00, ``mode[1:0]``, 2'b00, ``tile_last``, ``index[4:0]``}, from bit 31 down to bit 0;
#. then one word for each lane c = 0 to 31 of ``o_pix_acc``, in that order: the lane's 32-bit accumulator where c is below the tag's ``channels``, and zero otherwise.

Pixels come in tile order and, within a tile, in row order, so the order of these steps is fixed.

Each verdict of the drain checker is the kth verdict of the pass, counting from k = 0, and steps V_s of s = floor(k / 16). A verdict is a cycle with ``o_retire`` or with ``o_fault_valid``, which never meet.

* A retire steps V_s once with {4'h1, 19'b0, ``o_vote_corrected[8:0]``}.
* A fault steps V_s twice. The first word is {4'h2, ``o_rewind``, ``o_escalate``, ``o_uncorrectable``, 7'b0000000, ``mode[1:0]``, ``row[4:0]``, ``col[4:0]``, ``extra[5:0]``}, and the second {16'h0000, ``seq[15:0]``}, with the fields of ``o_fault``. The layer id of the fault event is not taken.

Verdicts come in tile order, so the order of these steps is fixed too. Credit returns are not compacted.

The pixels and verdicts of tiles 12 to 15, the trial part, step two registers of their own, P_T and V_T, by the same rules and in place of P_0 and V_0. Sig_0 therefore covers tiles 0 to 11 only.

The clear tile steps no register, and the signature registers keep their values over the clear step. The signature of sub-pass s is Sig_s = P_s XOR V_s, and that of the trial part Sig_T = P_T XOR V_T, taken after the end flush. ``SELFTEST_SIG`` shows the XOR of the signatures of the sub-passes that ran, without Sig_T.

Pair results
~~~~~~~~~~~~

Every column pair q (logical columns 2q and 2q + 1) has two more 32-bit registers, R_q for tiles 0 to 11 and RT_q for tiles 12 to 15, which start at 0xFFFFFFFF. Each pixel of those PERF tiles steps the register of its part twice, first with lane 2q and then with lane 2q + 1 of ``o_pix_acc``, in pixel order. Since PERF tiles never mismatch, each pair's register depends on its own lanes alone.

A fault event of a tile of sub-pass 1, 3 or 4, which mismatch on no tile of a fault-free array, marks pair ``col`` of the event, since a DUAL or TRIPLE channel c is computed on column pair c. Sub-passes 2 and 5 mismatch on every tile anyway, and a TRIPLE minority shows only in the vote count, so they name no pair.

Logical pair q fails in the regular part where R_q differs from its constant or a fault event marked it, and in the trial part where RT_q differs from its constant. Each result is assigned to the physical pair that computed it under the map of its part ("Spare-column repair" in the interface specification). Where the pass runs no trial part, tiles 12 to 15 belong to the regular part.

.. list-table:: Outcome of a pass
   :header-rows: 1

   * - Result
     - Rule
   * - Regular part fails
     - Sig_s differs from its constant for a sub-pass that ran, or the pass timed out or saw a stray result, or a pair failed in the regular part, or, without a trial part, Sig_T or RT_q differs from its constant
   * - Trial part fails
     - The pass ran a trial part, and Sig_T or any RT_q differs from its constant
   * - Diagnosed pair
     - The lowest physical pair that failed in the regular part

A pass whose regular part fails is a failed pass. A failure that no pair explains, such as a time-out, a stray result or a fault seen only in a TRIPLE vote count, leaves ``FAULT_PASS.PAIR_VALID`` clear and makes no repair. ``FAIL_SUBPASS`` names sub-pass 0 where only pair results or Sig_T failed.

With these patterns, every tile of sub-passes 2 and 5 is expected to mismatch, with no pixels, and every output of sub-pass 4 to be corrected by the vote. A reference model must take these outcomes from its own computation of the accumulators and of the checker's rules, not from this paragraph.

Expected constants
~~~~~~~~~~~~~~~~~~

The expected signatures are in the generated package ``chw_selftest_sig_pkg`` (``rtl/safety/chw_selftest_sig_pkg.sv``), written by ``dv/model/gen_selftest_sig.py``. Its first line says that it is generated by that script. It declares

.. code-block:: systemverilog

   parameter logic [5:0][31:0] SELFTEST_SIGNATURE = {
       32'h..., 32'h..., 32'h..., 32'h..., 32'h..., 32'h...
   };

   parameter logic [5:0][31:0] SELFTEST_SIGNATURE_INT8 = {
       32'h..., 32'h..., 32'h..., 32'h..., 32'h..., 32'h...
   };

in which element s, ``SELFTEST_SIGNATURE[s]``, is the expected Sig_s, so that the first word in the braces is sub-pass 5 and the last is sub-pass 0. The package also holds ``SELFTEST_TRIAL_SIGNATURE`` (Sig_T) and, with 16 elements indexed by pair, ``SELFTEST_PAIR_REGULAR`` (R_q) and ``SELFTEST_PAIR_TRIAL`` (RT_q), each with an ``_INT8`` twin. A fault-free array gives the same logical results under every map, so none of the constants depends on the map. A second parameter of the same form, ``SELFTEST_SIGNATURE_INT8``, holds the expected Sig_s of the same pass with ``int4`` = 0 on every tile. A build with the INT4 path compares with ``SELFTEST_SIGNATURE`` and a build without it with ``SELFTEST_SIGNATURE_INT8``. A build without TRIPLE compares elements 0 to 2 only.

Failures and time-out
~~~~~~~~~~~~~~~~~~~~~

The first failing sub-pass is the lowest s whose signature differs from its constant. A pixel whose ``seq`` is not below the number of tiles of the pass (96, or 48 without TRIPLE), or a verdict beyond that number, fails the pass. Where the tiles phase has not ended 3,968 cycles after the pass started, the pass is ended as a failure by time-out, and the safety unit stops feeding and runs the end flush. Where a pass fails by time-out or a stray result and no sub-pass signature differs, the failing sub-pass is floor(k / 16) of the first tile k without a verdict, or the last sub-pass where every tile has one. A whole pass, from the cycle in which the safety unit takes over the array to the cycle in which it hands it back, takes at most 4,096 cycles.

Memories
--------

Every memory above 4,096 bits sits behind a RAM wrapper, ``chw_ram_sp`` for one port and ``chw_ram_1r1w`` for one read and one write port. Both return the word one cycle after the read, and the behavioural array holds it until the next read. A read of a word in the cycle it is written returns undefined data, and ``chw_ram_1r1w`` asserts that no user does it. Where ``CHW_ASAP7_MACROS`` is defined, as in synthesis, a wrapper above 4,096 bits is tiled from the platform's macros and padded to whole macros. Otherwise, and in smaller wrappers, the memory is a behavioural array. The two-port wrapper takes ``fakeregfile_32x46`` for up to 32 words, ``fakeregfile_64x64`` for up to 64 and ``fakeregfile_128x64`` beyond, tiled in depth, and passes its bit write mask through to the macros.

The one-port wrapper tiles the ``fakeram7`` macro that its parameters ``MACRO_DEPTH`` and ``MACRO_WIDTH`` name. Every ``fakeram7`` macro of the platform can be named (64 x 21, 64 x 25, 64 x 28, 64 x 256, 128 x 64, 256 x 32, 256 x 34, 256 x 256 and 2,048 x 39, the default), and any other pair stops elaboration. A wrapper shallower than its macro uses the macro's lowest words. The macro's output is undefined after a write, so a user must take the read word in the cycle after the read.

``chw_ram_bank`` puts a wait register in front of a one-port wrapper, so that a user can present a read and a write of one RAM in the same cycle. The read, or a hold of the read data (``i_keep``), takes the port. A write that finds the port taken, or that arrives while another write waits, is kept in the wait register, and the waiting write is performed in the next cycle without a read or a hold. The wrapper's user must keep its writes far enough apart that a write never arrives while the port is taken and a write already waits, and must not read a word whose write still waits. ``chw_ram_bank`` asserts both rules (``a_write_room``, ``a_read_after_write``) and that the port never performs a write in a cycle with a read or a hold.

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
     - 16 ``chw_ram_bank``
     - 64 x 128
     - 64 ``fakeram7_256x32``
   * - Depthwise line buffer
     - 16 ``chw_ram_bank``
     - 64 x 256
     - 128 ``fakeram7_256x32``

Both line buffers use ``fakeram7_256x32``, whose pins lie on a pitch of 0.528 um, because the router could not bring out the 210 pins of ``fakeregfile_128x64``, which lie on a pitch of 0.144 um on one edge. Their RAMs are 64 words deep, so only a quarter of each macro's words is used.

The pooling line buffer (``chw_post_line``) keeps two rows of 16 bits per column and lane, for up to 256 columns. It is split into quarters of eight lanes because a band is split into sub-bands on quarter boundaries. A quarter is read and written only where the pixel's band has lanes in it. Each quarter keeps column c in bank c mod 4 at word c / 4, one ``chw_ram_bank`` each. A pixel reads its column in the read stage and writes it back one stage later, while the next pixel reads the next column, so the read and the write of one cycle fall in different banks. They meet in one bank only where a row of W columns ends and W mod 4 is 1, or where consecutive pixels are not neighbours. The write then waits one or two cycles, and its column is not read again before the next row. The RAM's output must stay valid while the pipeline stalls after a read, so each RAM holds its output (``i_keep``) from its read until the pipeline next advances, and a waiting write waits through the stall. A one-port RAM has no write mask, so the lanes of a quarter that lie outside the band are written back with the value that the same pixel read from them one stage earlier, which leaves their state unchanged for a later sub-band.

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
