Known issues
============

This list holds every failing test, every missed target, every feature not built yet and every weakness found so far. ``make test`` reads the failing-test entries below (the lines that begin with a test name in double back quotes), reports those tests as known failures and does not fail on them. Any other failing test fails ``make test``.

Failing tests
-------------

* ``test min/xfer_int4``: on the reduced build, a ``LOAD`` or ``STORE`` descriptor with the ``INT4`` bit set ends the job with ``DESC_ERROR`` at that descriptor, although the specification says that a transfer ignores the bit.
* ``test min/int4_out``: on the reduced build, a layer with the INT4 output format (``OUT_FMT`` 1) is accepted but writes each channel as an INT8 byte, not saturated to 4 bits and not packed two to a byte. The specification refuses only the ``INT4`` operand bit in that build, and the default build writes these layers correctly.

Features not built yet
----------------------

* The depthwise engine. A ``DWCONV`` descriptor ends the job with ``DESC_ERROR`` in every build, and ``CAPS[10]`` still reports the build option.
* The safety unit: the online array self-test, the scrub schedule and the self-test counter (``CNT_SELFTEST_FAIL`` stays at zero). Until the schedule is built, the top level runs the scrub at an interval of 1,024 cycles, the reset value of ``SCRUB_INTERVAL``, and ``SCRUB_SWEEPS`` stays at zero.
* The mode state machine's quiesce, drain and regroup steps for the depthwise engine. The engine has the issue hold, flush and chain-empty ports, but ``chw_top`` ties its hold and flush inputs low and does not read its chain-empty output yet.
* The safety unit: the online array self-test, the scrub engine and its schedule, and the self-test counter (``CNT_SELFTEST_FAIL`` stays at zero). The scratchpad arbiters have a lowest-priority scrub port that is tied off.
* The ``coverage`` make target, ``make pnr`` and the equivalence check of the netlists.
* The check that the routed netlist keeps the registers of redundant copies apart. ``make synth`` checks the synthesized netlist.
* Stuck-at coverage of the self-test, which needs the safety unit.
* The depthwise engine's side of the mode state machine. ``chw_top`` takes ``i_chain_empty`` of the command processor from the feeder alone, and the safety unit's ``i_job_block`` and ``i_policy_mode`` are tied to zero and PERF.

Waived mutants
--------------

``make mutants`` reads the entries below and reports these mutants as waived instead of failing on them. At most two may be listed.

* ``mutant 32``: the mutated loop over the banks runs one step past the last bank, where every read and write falls outside its array and is dropped, so the logic does not change. eqy proves the mutant equal to the design with ``dv/mutants/m32.eqy``.
* The scrub engine. The scratchpad arbiters have a lowest-priority scrub port that is tied off, and the scratchpad has no scrub interval input or sweep output yet, so the safety unit's scrub interval is not connected and ``SCRUB_SWEEPS`` stays at zero.
* The expected self-test signatures (see "Failing tests").
* The mode state machine's states. ``STATUS.MODE_STATE`` reads 0 (RUN), because the command processor takes a rise without quiesce, drain and regroup states and has no state output yet.
* Stuck-at coverage of the self-test on the PE and voter netlists has not been measured, so the 95% target is unverified.
* The ``coverage`` make target, ``make pnr`` and the equivalence check of the netlists.
* The check that the routed netlist keeps the registers of redundant copies apart. ``make synth`` checks the synthesized netlist.
* Stuck-at coverage of the self-test on the voter netlist. The vote and compare logic sits inside the drain checker's fill and readout modules, so there is no voter module to synthesize alone.
* The depthwise engine's side of the mode state machine. ``chw_top`` takes ``i_chain_empty`` of the command processor from the feeder alone.

Missed targets
--------------

* Stuck-at coverage of the self-test on the PE netlist is 81.0% for the worst of eight sampled PEs and 82.1% on average (``make stuck_at``, 400 faults drawn at random from 9,562, within 3.8% at 95% confidence), against a target of at least 95%. The pass drives every operand with ``int4`` low, so the INT4 products and their selection in the PE are never exercised, which is the likeliest cause. The undetected faults have not been analysed further.

* Timing at 600 MHz is met only before placement (``make synth``), and with a thin margin: the worst path, at +19 ps, runs from a DMA lane's request register through a scratchpad bank arbiter into the read-lane counters of post-processing, because a lane's ready depends on the other lanes' requests to the same bank. Place and route, timing at the fast corner and hold have not been run.
* Timing of the whole design has not been measured since the scratchpad lanes were buffered. ``make synth`` needs about 8 GB, and three runs were stopped when the shared host ran out of memory. The path that had the least margin before, from a DMA lane's request register through a scratchpad bank arbiter into the read-lane counters of post-processing, no longer exists, because every lane's ready now comes from a register in the scratchpad.
* The units were synthesized alone (``make synth SYNTH_TOP=UNIT``) with every port budgeted 500 ps. The scratchpad (+568 ps) and the DMA (+362 ps) have no endpoint under 167 ps, a tenth of the period. The feeder meets the clock but keeps less than that margin on about 40 paths between registers. They run from the early step decision of an activation fetch lane (``step_r``) into its own next value (+84 ps) and into the walk registers that it enables (+110 to +164 ps), and from the layer constants (``offset_r``, ``pair_r``) into the weight lanes' addresses (+91 to +123 ps). The feeder's ``i_abort`` input keeps only +17 ps under the 500 ps port budget, which is tighter than the register that drives it at the top level. Post-processing meets the clock too, and its requantization multiplier has no endpoint under 167 ps since the first stage forms 16x8 partial products. It keeps less than that margin on about 880 paths between registers, from the output format flag (``int32_r``) through the pipeline advance into the residual address step (+37 ps), the sequential multiplier (+53 ps) and the input accumulators (+94 ps). Its ``i_pix``, ``i_cfg`` and ``i_rd_req_ready`` inputs keep +45 to +94 ps under the port budget, and at the top level ``i_pix`` comes from a register of the drain checker. No timing exception covers these ports. Place and route, timing at the fast corner and hold have not been run.
* Timing at 600 MHz before placement. The last whole-design ``make synth`` run, made before the pooling line buffer's mask pins got their own register, missed the clock by 238 ps (total negative slack 56,625 ps). Its failing paths run from the write stage's lane mask of post-processing, whose bits each drove sixteen macro mask pins unbuffered, into the pooling column history. Synthesis of ``chw_post`` alone now meets the clock, and synthesis of ``chw_drain`` alone meets the clock with 300 ps to spare. The whole design has not been synthesized again since. Synthesis does not buffer nets that drive many macro pins, so a macro's address, enable and mask should come from a register that drives little else. Place and route, timing at the fast corner and hold have not been run.


Weaknesses
----------

* ``mode_skew_flush`` flips data bits of the feeder's chain and skew registers only. A flipped flag in a chain register at the array's input reaches a PE in the REGROUP cycle itself, before the flush acts, and the feeder asserts that a flush finds bubbles only, so flag flips would test the assertion rather than the flush.
* The mode tests aim events at single-cycle states by cycle counts measured in an earlier run. Where the design's timing moves, a test can miss a state and then fails with a message that names the state it never met.
* ``scrub_partial`` cannot aim a partial write at the cycle of a scrub write-back. It runs many partial writes into scrubbed words at the shortest interval and checks the stored data only.
* ``fault_rate`` raises DUAL tiles to TRIPLE only. PERF tiles mismatch only on a parity error, which no test can plant at the top level.
* The environment's check that ``o_irq`` never rises without a completion record can misfire where a record arrives while a read of ``CPL_STATUS`` waits behind other register reads, so tests that read registers continuously stop before a job completes.
* The mode, self-test and scrub tests find the scratchpad banks by the shape of their RAM wrappers and the feeder's registers by an instance path that contains ``feed``.
* Where several scratchpad banks report a corrected or uncorrectable read in the same cycle, only the lowest bank's event reaches the control interface. ``CNT_ECC_CORR`` and ``CNT_ECC_UNCORR`` can then undercount, and ``ECC_ADDR`` shows the lowest bank's word.
* The bank mapping spreads some pixel pitches badly. In the scratchpad unit test, 32 pixel bases at pitches of 120, 136 and 240 words give 7.39, 7.58 and 6.97 words per cycle on the 16 feeder lanes, below the 8 that both feeders need on average, so layers with these pitches run with feed bubbles.
* A third bit flip in a poisoned scratchpad word can make it read as a correctable word (16 of the 72 possible flips), which is beyond what SECDED covers.
* The command processor takes the failing address of a poison abort from the last uncorrectable scratchpad event. Where the scrub finds an uncorrectable word between a client's poisoned read and the abort, the completion record shows the scrub's word instead.
* The scratchpad unit testbench takes the cycle and row of each scrub grant from the design, to place the scrub in its own model of the words. It checks every sweep for its words, its length and the wait of each scrub access, but not the order in which a bank takes queued words and sweep steps.
* A scrub that waits too long masks every lane request of its bank, which adds a gate to the lane request path through the bank arbiter, the worst path of the last synthesis run. Synthesis has not been run since.
* The drain checker's hold buffer (about 160 Kbit) and the pooling line buffer of post-processing are built from flip-flops, because the reference flow has only single-port SRAM macros. Together with the feeders' word buffers they make the design about 555,000 flip-flops, which dominates its area.
* The bank mapping spreads some pixel pitches badly. In the scratchpad unit test, 32 pixel bases at pitches of 34, 120, 136 and 240 words give 7.96, 6.42, 7.52 and 6.90 words per cycle on the 16 feeder lanes, below the 8 that both feeders need on average, so layers with these pitches run with feed bubbles.
* The Liberty models of the register-file macros (``fakeregfile_64x64``, ``fakeregfile_128x64``, ``fakeregfile_32x46``) are given at one typical corner only, so ``make synth`` times the hold buffer and the pooling line buffer with typical macro delays inside a slow-corner run.
* The Liberty and LEF files of the register-file macros do not say what the read port gives between reads or when a word is read in the cycle it is written. The simulation models in ``dv/models/`` hold the last word read and return unknown bits for the written bits of such a word. The design never reads a word in the cycle it writes it, and the RAM wrapper asserts this.
* ``CNT_MISMATCH`` counts the outputs of the first mismatching row of each tile, as the fault record reports them, not every mismatching output. A column of corrupted outputs counts as one.
* The build without TRIPLE, INT4 and the depthwise engine runs a subset of the top-level tests (``min/`` in ``dv/tests.list``). Fault injection, the alert tests, pooling and residual sweeps run on the default build only.
* The drain checker tracks the failed attempts of one tile position at a time. A failure outside that position, before all of it has retired, restarts the count, so a later failure there counts from one again.
* The drain checker's own control state (slot table, pointers, attempt counter) is outside the redundancy domain.
* With ``CTRL.LAYER_REPLAY`` set, every mode rise restarts the layer, escalations included.
* The completion record of a ``MISMATCH`` abort has a failing address of zero. The fault records give the tile.
* The PE's assertion that a shadow load never meets a draining result fires when a fault is injected into a last flag, so fault-injection runs on the control flags must disable it.
* A scratchpad read waits in its lane buffer while its bank serves other lanes, so its latency is not fixed. Every client tracks its reads in order, and a client built to a fixed latency would return data to the wrong place.
* Mutant 1 no longer applies. Its line, the reset of the write address valid register of the DMA write engine, moved into the skid buffer module that both DMA address channels now share, so ``make mutants`` reports it as gone. Mutant 31 is drawn from that module and runs against the same test.
* The self-test drives every operand with ``int4`` low, so the INT4 products of the PE are not exercised by a pass.
* The self-test bypasses the feeders and their skew lines, the tile sequencer and post-processing. It covers the PE array and the drain checker's compare, vote, hold buffer and verdict logic only.
* A self-test pass can be requested while a job is queued but not yet taken, and it then runs first. With ``SELFTEST_CTRL.PERIODIC`` set and a short ``SELFTEST_INTERVAL``, passes can hold jobs back for most of the time.
* The fault-rate level counts fault records, including the records of parity errors, and a write to ``FAULT_WINDOW`` or ``FAULT_THRESHOLD`` discards the count of the current window.
* After an escalation, DRAIN also waits for the tiles of the old epoch that the feeder still holds, although the drain checker drops them. This lengthens the recovery by up to the rest of one tile and one further tile.
* The sequencer re-tiles only when it sees the new mode in REGROUP, so the first tile of the new mode is offered N/2 + 2 cycles (TRIPLE) or N + 2 cycles (DUAL) after the hold falls. The alert latency budget includes this time.
* The bound that the command processor asserts for DRAIN and for a replaying REGROUP, 8 x max(K, 32) + 2,048 cycles, is a generous limit chosen to leave room for feed bubbles, not a proven worst case.
* The simulator does not report the hits of the ``cover property`` statements in ``chw_cmd``. The ``unit/cmd`` testbench counts the states and transitions itself and fails if one is never reached.
* The depthwise engine checks no byte parity after the fork into lane copies, and its tags never carry ``parity_error``. Its line buffer, window and weight routing, sequencing and stream control are shared between copies up to the line buffer write, and a shared control upset is not detected.
* The depthwise line buffer holds four input rows, not two, so that the fetch of the next output row can overlap the stream of the last tile of the previous one. It needs 256 Kbit in two register-file wrappers.
* The first depthwise tile of each output row takes 33 cycles, because it loads two columns before its first pixel, and a row's last tile takes 32 cycles whatever its pixel count. A 56-pixel row therefore takes 65 cycles, and the 56x56 layer of ``unit/dw`` reaches 83.7% of the engine's peak. Stride 2 is limited by the fetch of two new input rows per output row.
* ``mutant 36``: the mutated loop over the channel groups of the depthwise sequencer runs one pass past the last group, which indexes a fifth group that does not exist, so its read finds no block and its write is dropped. eqy proves the mutant equal to the design with ``dv/mutants/m36.eqy``.
* In TRIPLE the drain lanes of the geometry's channels 8 to 15 take their valid bit from one lane each, so an upset there is compared against copies that share it.
* The self-test drives every operand with ``int4`` low, so the INT4 products of the PE are not exercised by a pass.
* The self-test bypasses the feeders and their skew lines, the tile sequencer and post-processing. It covers the PE array and the drain checker's compare, vote, hold buffer and verdict logic only.
* A self-test pass can be requested while a job is queued but not yet taken, and it then runs first. With ``SELFTEST_CTRL.PERIODIC`` set and a short ``SELFTEST_INTERVAL``, passes can hold jobs back for most of the time.
* The fault-rate level counts fault records, including the records of parity errors, and a write to ``FAULT_WINDOW`` or ``FAULT_THRESHOLD`` discards the count of the current window.
* The only run of ``make fault_campaign`` ends as failed. In two of its six shards (DUAL with INT8 operands, seed 103, and TRIPLE with INT4 operands, seed 106) the environment once read ``CPL_STATUS`` without ``VALID`` while ``o_irq`` was high, which its completion wait counts as a failed check. This happened twice in about 1,300 jobs. Whether the interrupt rises before the completion record can be read, or the check races a record written while the read was in flight, has not been found yet. Every flip and memory check of the campaign passed.
* ``dw_fault_inject`` and ``dw_replay`` cannot tell an idle depthwise lane register from a busy one, so their counts include flips that landed where no operand was held.
* ``make formal`` proves that no tile computes in two modes on the feeder alone, at N = 4, with its fetch lanes, read lanes and layer constants free. The mode state machine, the PE array and the drain checker's grouping of copies are outside the proof, and CI does not run ``make formal`` yet.
* DMA strides are unsigned, so a transfer cannot step backwards through memory, and descriptor fetches take priority over transfer bursts on the read address channel.
