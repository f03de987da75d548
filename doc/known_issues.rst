Known issues
============

This list holds every failing test, every missed target, every part not built yet and every weakness found so far. ``make test`` reads the failing-test entries below (the lines that begin with a test name in double back quotes), reports those tests as known failures and does not fail on them. Any other failing test fails ``make test``.

Failing tests
-------------

* ``test top/mode_alert_boundary``: the first TRIPLE tile comes later than one tile time plus 100 cycles after the alert in the three cases of "Missed targets" below (design review R15 to R17). Every output and mode check of the test passes.
* In Verilator only (``make coverage``), ``unit/ctrl`` fails: the run stops at its cycle watchdog, in the error pulse test with the coverage build and in the safety register test in a build without coverage, each time inside a ``fork`` that waits on a register access. It passes in the simulator. The cause has not been found.
* In Verilator only (``make coverage``), ``unit/dw`` fails at its first result check (drain lane (0, 0) of the first PERF tile reads 0 where the testbench expects -18,772, cycle 76). It passes in the simulator. The cause, a difference of the model or a sampling race in the testbench, has not been found.

Missed targets
--------------

* The alert target, at most one tile time plus 100 cycles from ``i_rad_alert`` to the first TRIPLE tile, is met inside a layer (``top/alert``) but missed in three cases that ``top/mode_alert_boundary`` measures on a 1x1 layer with K = 32, where the budget is 132 cycles (design review R15 to R17). An alert just after a layer's last tile is taken by the next layer, which starts only once every tile of the first has been written, so the first TRIPLE tile comes 199 cycles later with INT8 output and 603 cycles later with INT32 output. Where post-processing paces the tiles through the issue credits (INT32 output, 128 cycles per tile), a tile takes longer than max(K, 32) cycles and the alert takes 148 to 152 cycles. An alert during a self-test pass with a job waiting takes 3,376 cycles, because the pass runs to its end before the job starts. No design change short of overlapping layers keeps the bound at a layer end.
* Stuck-at coverage of the self-test on the PE netlist is 83.0% for the worst of eight sampled PEs and 84.1% on average (``make stuck_at``, 400 faults drawn at random from 9,562, within 3.6% at 95% confidence), against a target of at least 95%, after a second pattern set that feeds the odd tiles of every sub-pass as INT4 tiles (the first reached 81.0% and 82.1%). The voter netlist meets the target at 100% of its 1,088 faults. Of the 62 sampled faults that no PE detects, 14 sit on the clock tree (418 of the 9,562 faults), which the fault simulation neither injects nor models. Most of the others sit on the accumulator's hold path and on the select of the drain load: the pass feeds zero operands whenever ``valid`` is low and never leaves a gap inside a tile, so a stuck accumulator enable adds zero. A tile of 32 operands sums to at most 2^19 in magnitude, so accumulator bits 20 to 31 only ever hold copies of the sign. Operands with ``valid`` low but non-zero data inside some tiles would expose the first group at the cost of a longer pass.
* Line and branch coverage of the shipped builds (``make coverage``, target 90% of each) has not been measured, so the target fails. The top-level testbench verilates without errors in both builds, but Verilator writes it as about 216 MB of C++ in 565 files, most of it separate code for each instance that a ``force`` of the fault-injection and keep probes reaches (every PE and every ``chw_keep_reg``). Its compile at ``-O0`` takes about 18 CPU minutes, which did not finish on the shared machine in the time at hand, so no top-level test has run in Verilator. Only the unit testbenches of the command processor, DMA, tile sequencer, PE array, drain checker, feeder, post-processing and safety unit have run in Verilator so far, and in those units they cover 96.8% (safety unit) to 100% of the lines and 92.5% (safety unit) to 100% of the branches. The control unit, scratchpad and depthwise engine have no figure. Of the 47 cover points, 12 have not been hit: ``c_abort_selftest``, ``c_alert_last_drain``, the four padded stride-2 last tiles, the three scrub outcomes, ``c_selftest_fail_signature``, ``c_two_layers_in_flight`` and ``c_weight_double_error``, most of which only top-level tests reach. On the shared machine the unit builds took 3 to 16 minutes each, and ``unit/feed_init``, ``unit/spad`` and ``unit/spad_init`` ran past the 1,800-second limit given to them, so the scratchpad has no figure.
* The cover point ``c_two_layers_in_flight`` (a compute layer starting while the compute units still hold tiles of the layer before) cannot be hit until layer overlap is merged, and ``make coverage`` fails on it until then.

Not built yet
-------------

* ``make pnr``, the equivalence check of the netlists, gate-level simulation, and the check that the routed netlist keeps the registers of redundant copies apart. ``make synth`` checks the synthesized netlist.

Waived mutants
--------------

``make mutants`` reads the entries below and reports these mutants as waived instead of failing on them, once the equivalence proof named in the entry passes. At most two may be listed.

* ``mutant 32``: the mutated loop over the banks of the scrub engine runs one step past the last bank, where every read and write falls outside its array and is dropped, so the logic does not change. ``dv/mutants/m32.eqy`` proves the mutant equal to the design.
* ``mutant 36``: the mutated loop over the channel groups of the depthwise sequencer runs one pass past the last group, which indexes a fifth group that does not exist, so its read finds no block and its write is dropped. ``dv/mutants/m36.eqy`` proves the mutant equal to the design.

Mutant 1 no longer applies. Its line, the reset of the write address valid register of the DMA write engine, moved into the skid buffer module that both DMA address channels share, so ``make mutants`` reports it as gone. Mutant 34 is drawn from that module and runs against the same test.

Weaknesses
----------

Architecture and redundancy domain:

* The drain checker's own control state (slot table, pointers, attempt counter) is outside the redundancy domain, and so are address generation, sequencing and post-processing.
* The depthwise engine checks no byte parity after the fork into lane copies, and its tags never carry ``parity_error``. Its line buffer, window and weight routing, sequencing and stream control are shared between copies up to the line buffer write, so a shared control upset is not detected.
* The depthwise engine's stream control register feeds every MAC lane. An upset of its produce or mode bits on a tile's first pixel removes that pixel from drain lanes (0, 0) and (1, 0) together, so it can still hide the tile from the drain checker (design review R21, fixed for the lanes and their delay lines only).
* In TRIPLE the drain lanes of the geometry's channels 8 to 15 of a depthwise tile take their valid bit from one lane each, so an upset there is compared against copies that share it.
* The drain checker tracks the failed attempts of one tile position at a time. A failure outside that position, before all of it has retired, restarts the count, so a later failure there counts from one again.
* An upset in a skew register while the lanes hold bubbles can raise a parity error on a bubble, which costs a replay that is not needed. No output is wrong.
* ``CNT_MISMATCH`` counts the outputs of the first mismatching row of each tile, as the fault record reports them, not every mismatching output. A column of corrupted outputs counts as one.
* The completion record of a ``MISMATCH`` abort has a failing address of zero. The fault records give the tile.
* With ``CTRL.LAYER_REPLAY`` set, every mode rise restarts the layer, escalations included.

Mode changes:

* After an escalation, DRAIN also waits for the tiles of the old epoch that the feeder still holds, although the drain checker drops them. This lengthens the recovery by up to the rest of one tile and one further tile.
* The sequencer re-tiles only when it sees the new mode in REGROUP, so the first tile of the new mode is offered N/2 + 2 cycles (TRIPLE) or N + 2 cycles (DUAL) after the hold falls. The alert budget includes this time.
* In a ``DWCONV`` layer DRAIN can wait for the rest of the streaming tile and two more tiles, because the depthwise engine queues two tiles to keep its throughput, so the alert target of one tile time plus 100 cycles is not guaranteed there (design review R18). ``top/dw_alert`` passes but does not measure this bound.
* The bound that the command processor asserts for DRAIN and for a replaying REGROUP, 8 x max(K, 32) + 2,048 cycles, is a generous limit chosen to leave room for feed bubbles, not a proven worst case.
* Where a job aborts in DRAIN, the command processor pulses ``o_layer_abort`` in the first RUN cycle after it, one cycle later than the state table of the specification suggests. The job ends with the right status.
* ``o_eff_mode`` and ``STATUS.EFF_MODE`` follow a rise one cycle after the state machine has seen it. The specification does not fix this timing.

Safety unit and scrub:

* The self-test bypasses the feeders and their skew lines, the tile sequencer and post-processing. It covers the PE array and the drain checker's compare, vote, hold buffer and verdict logic only.
* A self-test pass can be requested while a job is queued but not yet taken, and it then runs first. With ``SELFTEST_CTRL.PERIODIC`` set and a short ``SELFTEST_INTERVAL``, passes can hold jobs back for most of the time.
* The fault-rate level counts fault records, including the records of parity errors, and a write to ``FAULT_WINDOW`` or ``FAULT_THRESHOLD`` discards the count of the current window.
* ``make stuck_at`` starts each netlist from an all-zero state, so a reset input stuck high goes unseen. It counts a PE fault as detected where any output of the PE differs, also in cycles whose drain valid bit is low, which the drain checker ignores, so its PE figure can be above what the signatures catch.
* A third bit flip in a poisoned scratchpad word can make it read as a correctable word (16 of the 72 possible flips), which is beyond what SECDED covers.

Scratchpad and memories:

* The bank mapping spreads some pixel pitches badly. In the scratchpad unit test, 32 pixel bases at pitches of 120, 136 and 240 words give 7.39, 7.58 and 6.97 words per cycle on the 16 feeder lanes, below the 8 that both feeders need on average, so layers with these pitches run with feed bubbles.
* A scratchpad read waits in its lane buffer while its bank serves other lanes, so its latency is not fixed. Every client tracks its reads in order, and a client built to a fixed latency would return data to the wrong place.
* The Liberty models of the register-file macros are given at one typical corner only, so ``make synth`` times the hold buffer and the line buffers with typical macro delays inside a slow-corner run.
* The Liberty and LEF files of the register-file macros do not say what the read port gives between reads or when a word is read in the cycle it is written. The simulation models in ``dv/models/`` hold the last word read and return unknown bits for the written bits of such a word. The design never reads a word in the cycle it writes it, and the RAM wrapper asserts this.
* The depthwise line buffer holds four input rows, not two, so that the fetch of the next output row can overlap the last tile of the previous one. It needs 256 Kbit in two register-file wrappers.
* DMA strides are unsigned, so a transfer cannot step backwards through memory, and descriptor fetches take priority over transfer bursts on the read address channel.

Performance and timing:

* The whole design meets 600 MHz before placement with no endpoint under a tenth of the period (``make synth``, worst slack +221 ps). Synthesized alone, the feeder keeps about 40 paths between registers under it (+84 to +164 ps: the early fetch step register into its next value, the step enable into the walk registers, and the layer constants into the weight-lane addresses), and post-processing about 880 (+37 to +167 ps, from the output-format flag through the pipeline advance into the residual address, the sequential multiplier and the first accumulator stage). These paths keep more than 167 ps in the whole design, so the figures of a unit alone depend on its 500 ps port budgets and on the run. Place and route, timing at the fast corner and hold have not been run, so the margin after placement is not known.
* The first depthwise tile of each output row takes 33 cycles, because it loads two columns before its first pixel, and a row's last tile takes 32 cycles whatever its pixel count, so a 56-pixel row takes 65 cycles. Stride 2 is limited by the fetch of two new input rows per output row.

Verification:

* The PE's assertion that a shadow load never meets a draining result fires when a fault is injected into a last flag, so fault-injection runs on the control flags must disable it.
* The build without TRIPLE, INT4 and the depthwise engine runs a subset of the top-level tests (``min/`` in ``dv/tests.list``). Fault injection, the alert tests, pooling and residual sweeps run on the default build only.
* The mode tests aim events at single-cycle states by cycle counts measured in an earlier run. Where the design's timing moves, a test can miss a state and then fails with a message that names the state it never met.
* ``mode_skew_flush`` flips data bits of the feeder's chain and skew registers only. A flipped flag in a chain register at the array's input reaches a PE in the REGROUP cycle itself, before the flush acts, and the feeder asserts that a flush finds bubbles only.
* ``scrub_partial`` cannot aim a partial write at the cycle of a scrub write-back. It runs many partial writes into scrubbed words at the shortest interval and checks the stored data only.
* ``fault_rate`` raises DUAL tiles to TRIPLE only. PERF tiles mismatch only on a parity error, which no test can plant at the top level.
* The mode, self-test and scrub tests find the scratchpad banks by the shape of their RAM wrappers and the feeder's registers by an instance path that contains ``feed``.
* The scratchpad unit testbench takes the cycle and row of each scrub grant from the design, to place the scrub in its own model of the words. It checks every sweep for its words, its length and the wait of each scrub access, but not the order in which a bank takes queued words and sweep steps.
* ``dw_fault_inject`` and ``dw_replay`` cannot tell an idle depthwise lane register from a busy one, so their counts include flips that landed where no operand was held.
* The only run of ``make fault_campaign`` ended as failed on a check of the environment, not of the design: twice in about 1,300 jobs the environment read ``CPL_STATUS`` without ``VALID`` while ``o_irq`` was high. The check then took any raised interrupt as a job interrupt. It now reads ``IRQ_STATUS`` and reads ``CPL_STATUS`` again before it fails, and the campaign has not been run again since.
* ``make formal`` proves that no tile is fed in two modes on the feeder alone, at N = 4, with its fetch lanes, read lanes and layer constants free. The mode state machine, the PE array and the drain checker's grouping of copies are outside that proof.
* The simulator does not report the hits of the ``cover property`` statements in ``chw_cmd``. The ``unit/cmd`` testbench counts the states and transitions itself and fails if one is never reached.
* ``make coverage`` runs the tests marked ``--random-init`` with every variable of the Verilator model drawn at random, testbench included, where the simulator randomizes only the named module.
* The cover points of ``dv/coverage`` count hits from every test, so a point reached only in a unit testbench (for example a scrub outcome in ``unit/spad``) was checked against that unit's model, not the top-level model. ``c_replay_mismatch`` counts the escalation pulse of the drain checker, which the second mismatch of a tile raises, and ``c_weight_double_error`` counts a poisoned read of a weight lane, not the abort that must follow it.
