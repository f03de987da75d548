Known issues
============

This list holds every failing test, every missed target, every feature not built yet and every weakness found so far. ``make test`` reads the failing-test entries below (the lines that begin with a test name in double back quotes), reports those tests as known failures and does not fail on them. Any other failing test fails ``make test``.

Failing tests
-------------

* ``test top/mode_replay_regroup``: the rewind and the escalation meet QUIESCE and DRAIN, but within its tries the test did not land either in the single REGROUP cycle, because REGROUP starts a fixed time after a tile's feed ends and the test's tile-length search did not reach the verdict's cycle. Every outcome it checked was right.
* ``test top/mode_rise_rise``: within its tries the second rise met QUIESCE and DRAIN but never the single REGROUP cycle, whose cycle moved between runs by more than the test's aim allows. In the last run one try was also judged wrongly, because the test took the lag of ``o_eff_mode`` from the second walk's QUIESCE; it now takes it from the first walk, and that change has not been run. Every mode change outcome that met its state was right, and no DUAL tile was issued.

Features not built yet
----------------------

* The depthwise engine. A ``DWCONV`` descriptor ends the job with ``DESC_ERROR`` in every build, and ``CAPS[10]`` still reports the build option.
* The ``coverage`` and ``formal`` make targets, ``make pnr`` and the equivalence check of the netlists.
* The check that the routed netlist keeps the registers of redundant copies apart. ``make synth`` checks the synthesized netlist.
* Stuck-at coverage of the self-test on the PE and voter netlists has not been measured, so the 95% target is unverified.
* The depthwise engine's side of the mode state machine. ``chw_top`` takes ``i_chain_empty`` of the command processor from the feeder alone.

Missed targets
--------------

* None measured as missed. Timing at 600 MHz is met only before placement (``make synth``), and with a thin margin: the worst path, at +19 ps, runs from a DMA lane's request register through a scratchpad bank arbiter into the read-lane counters of post-processing, because a lane's ready depends on the other lanes' requests to the same bank. Place and route, timing at the fast corner and hold have not been run.

Weaknesses
----------

* ``mode_skew_flush`` flips data bits of the feeder's chain and skew registers only. A flipped flag in a chain register at the array's input reaches a PE in the REGROUP cycle itself, before the flush acts, and the feeder asserts that a flush finds bubbles only, so flag flips would test the assertion rather than the flush.
* The mode tests aim events at single-cycle states by cycle counts measured in an earlier run. Where the design's timing moves, a test can miss a state and then fails with a message that names the state it never met.
* ``scrub_partial`` cannot aim a partial write at the cycle of a scrub write-back. It runs many partial writes into scrubbed words at the shortest interval and checks the stored data only.
* ``fault_rate`` raises DUAL tiles to TRIPLE only. PERF tiles mismatch only on a parity error, which no test can plant at the top level.
* The environment's check that ``o_irq`` never rises without a completion record can misfire where a record arrives while a read of ``CPL_STATUS`` waits behind other register reads, so tests that read registers continuously stop before a job completes.
* The mode, self-test and scrub tests find the scratchpad banks by the shape of their RAM wrappers and the feeder's registers by an instance path that contains ``feed``.
* Where several scratchpad banks report a corrected or uncorrectable read in the same cycle, only the lowest bank's event reaches the control interface. ``CNT_ECC_CORR`` and ``CNT_ECC_UNCORR`` can then undercount, and ``ECC_ADDR`` shows the lowest bank's word.
* The bank mapping spreads some pixel pitches badly. In the scratchpad unit test, 32 pixel bases at pitches of 34, 120, 136 and 240 words give 7.96, 6.42, 7.52 and 6.90 words per cycle on the 16 feeder lanes, below the 8 that both feeders need on average, so layers with these pitches run with feed bubbles.
* A third bit flip in a poisoned scratchpad word can make it read as a correctable word (16 of the 72 possible flips), which is beyond what SECDED covers.
* The command processor takes the failing address of a poison abort from the last uncorrectable scratchpad event. Where the scrub finds an uncorrectable word between a client's poisoned read and the abort, the completion record shows the scrub's word instead.
* A scrub that waits too long masks every lane request of its bank, which adds a gate to the lane request path through the bank arbiter, the worst path of the last synthesis run. Synthesis has not been run since.
* The drain checker's hold buffer (about 160 Kbit) and the pooling line buffer of post-processing are built from flip-flops, because the reference flow has only single-port SRAM macros. Together with the feeders' word buffers they make the design about 555,000 flip-flops, which dominates its area.
* ``CNT_MISMATCH`` counts the outputs of the first mismatching row of each tile, as the fault record reports them, not every mismatching output. A column of corrupted outputs counts as one.
* The top-level tests run on the default build only. The build without TRIPLE, INT4 and the depthwise engine is covered by lint, the synthesis front end and the control interface and command processor unit tests.
* The drain checker tracks the failed attempts of one tile position at a time. A failure outside that position, before all of it has retired, restarts the count, so a later failure there counts from one again.
* The drain checker compares every drained output, including rows beyond a tile's pixel count and channels beyond its channel count, so an upset there causes a replay that is not strictly needed.
* The drain checker's own control state (slot table, pointers, attempt counter) is outside the redundancy domain.
* With ``CTRL.LAYER_REPLAY`` set, every mode rise restarts the layer, escalations included.
* The completion record of a ``MISMATCH`` abort has a failing address of zero. The fault records give the tile.
* The PE's assertion that a shadow load never meets a draining result fires when a fault is injected into a last flag, so fault-injection runs on the control flags must disable it.
* The self-test drives every operand with ``int4`` low, so the INT4 products of the PE are not exercised by a pass.
* The self-test bypasses the feeders and their skew lines, the tile sequencer and post-processing. It covers the PE array and the drain checker's compare, vote, hold buffer and verdict logic only.
* A self-test pass can be requested while a job is queued but not yet taken, and it then runs first. With ``SELFTEST_CTRL.PERIODIC`` set and a short ``SELFTEST_INTERVAL``, passes can hold jobs back for most of the time.
* The fault-rate level counts fault records, including the records of parity errors, and a write to ``FAULT_WINDOW`` or ``FAULT_THRESHOLD`` discards the count of the current window.
* After an escalation, DRAIN also waits for the tiles of the old epoch that the feeder still holds, although the drain checker drops them. This lengthens the recovery by up to the rest of one tile and one further tile.
* The sequencer re-tiles only when it sees the new mode in REGROUP, so the first tile of the new mode is offered N/2 + 2 cycles (TRIPLE) or N + 2 cycles (DUAL) after the hold falls. The alert latency budget includes this time.
* The bound that the command processor asserts for DRAIN and for a replaying REGROUP, 8 x max(K, 32) + 2,048 cycles, is a generous limit chosen to leave room for feed bubbles, not a proven worst case.
* The simulator does not report the hits of the ``cover property`` statements in ``chw_cmd``. The ``unit/cmd`` testbench counts the states and transitions itself and fails if one is never reached.
* DMA strides are unsigned, so a transfer cannot step backwards through memory, and descriptor fetches take priority over transfer bursts on the read address channel.
