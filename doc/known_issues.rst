Known issues
============

This list holds every failing test, every missed target, every feature not built yet and every weakness found so far. ``make test`` reads the failing-test entries below (the lines that begin with a test name in double back quotes), reports those tests as known failures and does not fail on them. Any other failing test fails ``make test``.

Failing tests
-------------

* ``test min/xfer_int4``: on the reduced build, a ``LOAD`` or ``STORE`` descriptor with the ``INT4`` bit set ends the job with ``DESC_ERROR`` at that descriptor, although the specification says that a transfer ignores the bit.
* ``test min/int4_out``: on the reduced build, a layer with the INT4 output format (``OUT_FMT`` 1) is accepted but writes each channel as an INT8 byte, not saturated to 4 bits and not packed two to a byte. The specification refuses only the ``INT4`` operand bit in that build, and the default build writes these layers correctly.

Features not built yet
----------------------

* The mode state machine's quiesce, drain and regroup steps for the depthwise engine. The engine has the issue hold, flush and chain-empty ports, but ``chw_top`` ties its hold and flush inputs low and does not read its chain-empty output yet.
* The safety unit: the online array self-test, the scrub engine and its schedule, and the self-test counter (``CNT_SELFTEST_FAIL`` stays at zero). The scratchpad arbiters have a lowest-priority scrub port that is tied off.
* The ``coverage`` and ``formal`` make targets, ``make pnr`` and the equivalence check of the netlists.
* The check that the routed netlist keeps the registers of redundant copies apart. ``make synth`` checks the synthesized netlist.
* Stuck-at coverage of the self-test, which needs the safety unit.

Missed targets
--------------

* None measured as missed. Timing at 600 MHz is met only before placement (``make synth``), and with a thin margin: the worst path, at +19 ps, runs from a DMA lane's request register through a scratchpad bank arbiter into the read-lane counters of post-processing, because a lane's ready depends on the other lanes' requests to the same bank. Place and route, timing at the fast corner and hold have not been run.

Weaknesses
----------

* Where several scratchpad banks report a corrected or uncorrectable read in the same cycle, only the lowest bank's event reaches the control interface. ``CNT_ECC_CORR`` and ``CNT_ECC_UNCORR`` can then undercount, and ``ECC_ADDR`` shows the lowest bank's word.
* The bank mapping spreads some pixel pitches badly. In the scratchpad unit test, 32 pixel bases at pitches of 34, 120, 136 and 240 words give 7.96, 6.42, 7.52 and 6.90 words per cycle on the 16 feeder lanes, below the 8 that both feeders need on average, so layers with these pitches run with feed bubbles.
* A third bit flip in a poisoned scratchpad word can make it read as a correctable word (16 of the 72 possible flips), which is beyond what SECDED covers.
* The drain checker's hold buffer (about 160 Kbit) and the pooling line buffer of post-processing are built from flip-flops, because the reference flow has only single-port SRAM macros. Together with the feeders' word buffers they make the design about 555,000 flip-flops, which dominates its area.
* ``CNT_MISMATCH`` counts the outputs of the first mismatching row of each tile, as the fault record reports them, not every mismatching output. A column of corrupted outputs counts as one.
* The build without TRIPLE, INT4 and the depthwise engine runs a subset of the top-level tests (``min/`` in ``dv/tests.list``). Fault injection, the alert tests, pooling and residual sweeps run on the default build only.
* The drain checker tracks the failed attempts of one tile position at a time. A failure outside that position, before all of it has retired, restarts the count, so a later failure there counts from one again.
* The drain checker compares every drained output, including rows beyond a tile's pixel count and channels beyond its channel count, so an upset there causes a replay that is not strictly needed.
* The drain checker's own control state (slot table, pointers, attempt counter) is outside the redundancy domain.
* With ``CTRL.LAYER_REPLAY`` set, every mode rise restarts the layer, escalations included.
* The completion record of a ``MISMATCH`` abort has a failing address of zero. The fault records give the tile.
* The PE's assertion that a shadow load never meets a draining result fires when a fault is injected into a last flag, so fault-injection runs on the control flags must disable it.
* The depthwise engine checks no byte parity after the fork into lane copies, and its tags never carry ``parity_error``. Its line buffer, window and weight routing, sequencing and stream control are shared between copies up to the line buffer write, and a shared control upset is not detected.
* The depthwise line buffer holds four input rows, not two, so that the fetch of the next output row can overlap the stream of the last tile of the previous one. It needs 256 Kbit in two register-file wrappers.
* A depthwise tile takes 33 cycles, so a layer whose output rows are a multiple of 32 pixels reaches at most 97% of the engine's peak, and a 56-pixel row, split into tiles of 32 and 24 pixels, at most 85%. Stride 2 is limited by the fetch of two new input rows per output row.
* In TRIPLE the drain lanes of the geometry's channels 8 to 15 take their valid bit from one lane each, so an upset there is compared against copies that share it.
* The only run of ``make fault_campaign`` ends as failed. In two of its six shards (DUAL with INT8 operands, seed 103, and TRIPLE with INT4 operands, seed 106) the environment once read ``CPL_STATUS`` without ``VALID`` while ``o_irq`` was high, which its completion wait counts as a failed check. This happened twice in about 1,300 jobs. Whether the interrupt rises before the completion record can be read, or the check races a record written while the read was in flight, has not been found yet. Every flip and memory check of the campaign passed.
* ``dw_fault_inject`` and ``dw_replay`` cannot tell an idle depthwise lane register from a busy one, so their counts include flips that landed where no operand was held.
* DMA strides are unsigned, so a transfer cannot step backwards through memory, and descriptor fetches take priority over transfer bursts on the read address channel.
