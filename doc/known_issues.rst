Known issues
============

This list holds every failing test, every missed target, every part not built yet and every weakness found so far. ``make test`` reads the failing-test entries below (the lines that begin with a test name in double back quotes), reports those tests as known failures and does not fail on them. Any other failing test fails ``make test``.

``make coverage`` reads the missed-target entries in the same way. An entry that begins with ``coverage lines BUILD`` or ``coverage branches BUILD`` in double back quotes (BUILD is ``default``, ``reduced`` or ``both``) lists a line or branch figure under 90%, and one that begins with ``cover c_NAME`` lists a cover point that no test hits. ``make coverage`` prints each listed miss as a KNOWN MISS and does not fail on it, and it fails on any miss that is not listed. A listed miss is still a missed target, never a pass.

Failing tests
-------------

No test of ``dv/tests.list`` is known to fail in the simulator. ``make coverage`` also reads entries that begin with ``coverage test NAME``, which list a test that fails in its Verilator run alone.

* ``coverage test unit/drain_floor_n4`` fails in Verilator with 1 of 29,423 checks. Its floor raises are aimed from cycle counts of the tiles that the testbench issues, and the test requires that no verdict falls within 4 cycles of a floor change that decides it, since the specification does not fix the cycle in which the checker compares an epoch with its floor. Verilator draws other random tiles from the same seed, and in the third PERF case with back-pressure one verdict fell within those 4 cycles (``floor raise, MODE_PERF, case 3, backpressure 1: 1 verdicts within 4 cycles of a floor change that decides them``). Every other check passed, no check of the design's verdicts failed, and the test passes in the simulator. The run left its coverage file, which the figures include.

Missed targets
--------------

* Place and route (``make pnr``) signs off every unit of the top level alone (see "Layout and gate-level checks" in the README), and both line-buffer builds are left with router violations at their macro pins. Each holds 16 ``fakeregfile_128x64`` macros, which have 212 pins on one edge, one on every M4 track, and the router finds the pins hemmed in by obstructions and supply wires. The depthwise line buffer alone (``chw_ram_1r1w:WIDTH=1024,DEPTH=128``, 3,089 ports) fails after two attempts. At 45% utilization the macro placer kept only 36% of each 10 um halo, and the run was stopped with 3,915 violations after four iterations. At 20% utilization the whole halos fit, but 1,415 violations remain (542 metal spacing, 253 end-of-line, 172 end-of-line keep-out, 109 corner spacing and 106 shorts on M4, the rest on M5, M6 and the vias between M3 and M7), nearly all at the pin edges of four of the 16 macros, and 854 of them between a signal and a supply net (``make pnr`` on commit e53f8a2). The post-processing line buffer (``chw_post_line``) fails after two attempts as well. At 20% utilization 846 violations remain (376 metal spacing, 141 end-of-line, 113 end-of-line keep-out, 106 shorts and 55 corner spacing on M4, the rest on M5 and V4), 512 of them with a supply net (``make pnr`` on commit f5cde83). A second attempt on commit 66abd5b, with the cell rows kept 10 um from the macros instead of 2 um (``MACRO_ROWS_HALO_X`` and ``MACRO_ROWS_HALO_Y`` set to 10 in the environment, not in ``syn/config.mk``), left 1,199, and a trial on commit 0db5342 with the 2 um halo of the earlier top-level run (``MACRO_PLACE_HALO`` set on the command line of the flow, which was run by hand up to detailed routing) left 1,003, so the halo alone does not decide it. The final extraction refused the first attempt of each for its faults (138 and 95), so no sign-off slack exists, and their equivalence was not checked. The earlier top-level run at N = 4, with a 2 um halo, left 299 of its 302 violations at one of its 48 macros of this kind.

* CI on two cores: missed: 58 min 5 s of wall time on commit 4f211ef, with the four boundary and self-test tests, the one-cycle reset test and three N = 4 tests of pooling, residual and INT32 output added to the fast list, while ``make regress`` and a gate-level run used the other six cores (``make test`` 25 min 24 s, ``make coverage`` 22 min 24 s, ``make mutants`` 8 min 50 s). At 2.7 times that time a slower two-core machine would pass the 120-minute limit and the ``make test`` time-out. Before that, 49 min 56 s of wall time and 5,641 s of processor time on commit 94566a6, in a fresh clone with an empty ``HOME``, limited to two cores of the 8-core machine (``taskset -c 0,1``), against 40 minutes, which leaves room for a CI machine 2.7 times slower than this one within the 120-minute limit. By stage: the installs 11 s of wall time (11 s of processor time), ``make lint`` beside ``make elab`` 62 s (64 s), ``make test`` 17 min 37 s (1,765 s, 85 tests) with ``make formal`` beside it (332 s of processor time), ``make coverage`` 23 min 1 s (1,825 s in four Verilator builds and 677 s in 27 tests) and ``make mutants`` 8 min 3 s (962 s). The other six cores ran other work throughout, with a load average between 8 and 35, and the same tests took up to 1.3 times more processor time than with the machine quieter (``top/alert`` 240 s against 184 s). The first two-core run, on commit 7a4f0d5 with the first fast list of 98 tests and a coverage subset with four unit builds built three at a time, took 25 min 25 s in ``make test`` (2,613 s of processor time) and 25 min 16 s in ``make coverage`` (2,459 s in six builds and 486 s in 29 tests), and was stopped in ``make mutants``. The top-level Verilator builds (851 to 956 s of processor time each) and the simulator's compile for each top-level test (see "Verification") are the largest parts that remain. The stage time-outs of ``.ci/run`` (120, 240, 2,400, 3,000 and 1,300 s, 7,060 s in all) give ``make test`` and ``make coverage`` about 2.2 times their time in this run, not the 2.7 times that a slower machine would need, because the 120 minutes cannot hold more. On commit 158ac77, before the fast list, ``make test`` over all 156 tests took 9,036 s of processor time on 8 cores and ``make coverage`` 8,576 s in 39 builds and 5,920 s in tests. The coverage builds keep only their executables, test and mutant logs keep their first 8 MB and last 1 MB, ``.ci/run`` drops the simulator's build cache before ``make coverage``, and it prints the free disk space before each stage, since an earlier CI run failed when its disk filled.

* The whole design meets 600 MHz before placement but not with a tenth of the period left on every path (``make synth`` on commit 781e711, worst slack +40.3 ps, 1,112 endpoints under 167 ps, none below zero). Every one of them starts at the count of a lane queue of post-processing's writer (``u_post.u_writer.g_lane[*].u_queue.count_r``) and ends at a pipeline register of post-processing's lanes (``u_post.u_lanes.g_lane[*].u_lane.rquot_s12`` and its neighbours), through the writer stall and the pipeline advance, and the run's estimate of the layout puts the period at 1,325 ps. The run on commit 78b4d1c, whose post-processing RTL is the same, met with +272.6 ps and no endpoint under 167 ps, so the margin of this cone moves by more than 230 ps between runs. A writer stall formed a cycle ahead from the queue counts, with a queue entry of slack for it, would take this cone apart, and it has not been built. One run's margin is not a bound. Commit 78b4d1c registers post-processing's pixel ready behind a two-entry input buffer. Before it, the run on commit 708fb09 had +78.8 ps and 537 endpoints under 167 ps, all in the drain checker's output registers (``u_drain.u_out.out_acc_r`` and its neighbours), whose enable followed post-processing's pixel ready. 525 started at the counts of post-processing's residual queues and 12 at the scratchpad's read skid registers. On the worst of them synthesis drove a queue count through one small inverter with a fan-out of 44 (298 ps). The run on commit 580f372, whose RTL differed only in the activation fetch lane's wrap flags, met with +226.9 ps and no endpoint under 167 ps, so the margin of that cone moved by more than 140 ps between runs. The 20 worst paths of the run on commit 78b4d1c all start at the writer's ``mid_last_r`` in post-processing, which synthesis drives through one small inverter with a fan-out of 33 (252 ps), and run through the pipeline advance into the enables of post-processing's lanes. No path of the drain checker is among them. The run's own estimate of the layout, which counts wires, the clock tree and port buffers, puts the period at 1,135 ps, with its latest path inside a post-processing lane. Earlier runs of the same target found other paths, each changed in the RTL since. The run on commit 9c2dc6c met the clock with +35.2 ps and had 128 endpoints under 167 ps: 56 behind the depthwise fetch unit's stride flag into layer control, 28 PE product registers behind the INT4 flag of the PE's control hop, and 41 in post-processing. The run on commit 0862dee missed by 196.8 ps, with 138 endpoints below zero behind the read pointer of the DMA's store group queue. The run on commit f3d0547's parent missed by 22.9 ps at post-processing's next residual position, where synthesis had shared one adder between a step and a reposition behind the accept select, and the run on commit f3d0547 met with +143.6 ps but left 14 of the drain checker's output registers under 167 ps behind post-processing's writer stall. Synthesis builds unchanged logic differently from run to run. The DMA path that missed by 196.8 ps on commit 0862dee had met with more than 167 ps on commit 9c2dc6c with the same RTL. The slack comes from the synthesis timing report, which takes the clock as ideal and each wire by its fan-out, and the full-size design has not been placed.

Not built yet
-------------

* A top-level layout with no router DRC violation and with its timing met, and the equivalence proof of a routed top-level netlist. An equivalence run on the synthesized top-level netlist at N = 4 gave no answer after 37 minutes and 9.1 GB.

Surviving mutants
-----------------

``make mutants`` reports the mutants below as known survivors and does not fail on them. Each is a survivor that neither a test kills nor a waiver covers.

* ``survivor 48``: the loop over the two layer contexts in ``chw_cmd_mode`` runs one pass past the last context. The extra pass reads ``i_ctx_busy[2]``, past the end of a 2-bit vector, and only inside its ``if`` the minimum mode and fault level of context 2. A four-state run reads ``i_ctx_busy[2]`` as unknown, so its ``if`` is not taken and nothing unknown reaches the loop's results. A two-state run reads it either as 0, which also skips the ``if``, or as ``i_ctx_busy[0]`` with the minimum mode and fault level of context 0. A small module with the same loop read index 2 as index 0 both in Verilator 5.052 and in the simulator with a random two-state start. The extra pass then repeats the pass of context 0, and taking the higher of a mode and itself leaves the mode unchanged. The loop's results (the flight mode and the layer level) are therefore equal in every cycle under each reading, so neither a check of their values nor a check for unknown bits can tell the mutant apart, and no test can kill it. ``dv/mutants/m48.eqy`` proves the mutant equal to the design. ``make mutants`` does not run that proof, since both waivers are taken. From the repository root, ``mkdir -p build/mutants/m48/rtl/cmd && sed '0,/c < LAYER_CTXS;/s//c <= LAYER_CTXS;/' rtl/cmd/chw_cmd_mode.sv >build/mutants/m48/rtl/cmd/chw_cmd_mode.sv && eqy -f dv/mutants/m48.eqy -d build/eqy_m48`` makes the mutant copy, changing the first of the two loops over the contexts, and runs the proof, which passed in 2 s of processor time.

Waived mutants
--------------

``make mutants`` reads the entries below and reports these mutants as waived instead of failing on them, once the equivalence proof named in the entry passes. At most two may be listed.

* ``mutant 32``: the mutated loop over the banks of the scrub engine runs one step past the last bank, where every read and write falls outside its array and is dropped, so the logic does not change. ``dv/mutants/m32.eqy`` proves the mutant equal to the design.
* ``mutant 36``: the mutated loop over the channel groups of the depthwise sequencer runs one pass past the last group, which indexes a fifth group that does not exist, so its read finds no block and its write is dropped. ``dv/mutants/m36.eqy`` proves the mutant equal to the design.

Mutant 29 no longer applies either. Its line in ``chw_pe`` was rewritten when the PE gained the self-test preload and clear, so ``make mutants`` reports it as gone.

Mutant 1 no longer applies. Its line, the reset of the write address valid register of the DMA write engine, moved into the skid buffer module that both DMA address channels share, so ``make mutants`` reports it as gone. Mutant 34 is drawn from that module and runs against the same test.

Mutant 38 no longer applies. Its line, the refill of the depthwise sequencer's own issue credit, went when the sequencer began to take its credits from the pool that it shares with the tile sequencer, so ``make mutants`` reports it as gone.

Weaknesses
----------

Architecture and redundancy domain:

* The drain checker's own control state (slot table, pointers, attempt counter) is outside the redundancy domain, and so are address generation, sequencing and post-processing.
* The depthwise engine checks no byte parity after the fork into lane copies, and its tags never carry ``parity_error``. Its fetch unit, line buffer addresses, weight staging register, sequencer and the stream's own step, tile and column registers are shared between copies, so an upset there spoils every copy alike and is not detected. Each copy has its own step control from the fork on.
* A tile committed with a pixel count of zero gets its read and sent flags at the verdict, but the read pointer moves on only when a read ends or a dropped slot is skipped. The readout would stop at that slot, and once the slot is released it would wait there for the tile that takes the slot next, so the committed tiles behind it would be read out of order or, at the end of a layer, never. The tile sequencer and the self-test never hand over a tile without pixels (``chw_tileseq`` asserts it), so only the harness of the ``slice`` proofs, which offers any pixel count, reaches that branch. For this reason the helper invariants of ``slice`` ``drain`` leave out the read pointer's place in the ring.
* The drain checker tracks the failed attempts of one tile position at a time. A failure outside that position, before all of it has retired, restarts the count, so a later failure there counts from one again.
* An upset in a skew register while the lanes hold bubbles can raise a parity error on a bubble, which costs a replay that is not needed. No output is wrong.
* An upset of the feeder's route mode register to the unused code 3 spoils the parity of every chain lane for the operands routed under that code, so the tile fails its parity check and is replayed in its own mode. An upset to another mode code gives the copies of most outputs different operands, so the tile is outvoted or replayed. ``feed_mode_flip`` runs one flip each from TRIPLE and DUAL to code 3 and to PERF, on seed 1 in the simulator only.
* The feeder's route logic between the mode register and the chain lane registers is shared by both chain lanes of a row, and so by every copy of the outputs that the row feeds. A fault in that logic, as distinct from an upset of the register, can give every copy the same wrong operand, which the compare and the vote cannot see. No test plants a fault in that logic.
* ``CNT_MISMATCH`` counts the outputs of the first mismatching row of each tile, as the fault record reports them, not every mismatching output. A column of corrupted outputs counts as one.
* The completion record of a ``MISMATCH`` abort has a failing address of zero. The fault records give the tile.
* With ``CTRL.LAYER_REPLAY`` set, every mode rise restarts the newest layer, escalations included, even where the escalation came from a tile of the older layer.
* Before the route spoiled the parity under the unused mode code, a probe run on commit dd2b009 showed that one upset of ``op_mode_r`` from TRIPLE (2'b10) to 2'b11 routed the activations as in PERF and the weights as in TRIPLE, so two copies of each output took the same wrong operand and outvoted the third with no parity error. ``feed_mode_flip`` fails in the same way on the RTL without the change. Synthesis shares the route logic of the two chain lanes of each row and column (763 cells in ``make synth`` on commit 9c2dc6c), which is the weakness of the entry above.
* ``syn/check_copies.py`` checks that the registers of redundant copies stay apart in the netlist, not the logic in front of them. In ``make synth`` on commits dd2b009, 9c2dc6c, 0862dee, 580f372, 708fb09 and 78b4d1c synthesis warned that the input logic of copies may be shared, for the depthwise control copies and for 2,544, 2,540, 2,540, 2,545, 2,545 and 2,549 registers named from the weight register of depthwise lane 0 on, where it cut its search for shared logic short. A probe of the netlist of commit 9c2dc6c, not kept in the repository, traced the input logic of every depthwise lane register back to registers, macros and ports. It found 1,364 cells that feed two lanes holding copies of one output (lanes m and m + 16, m and m + 8, or m + 8 and m + 16). 943 of them read only the fetch unit's weight staging register, which the copies share by design (see above), and the others read only the reset, abort, flush and layer control inputs, so a transient upset in these cells reaches every copy alike. None of them reads a register of a lane or of a control copy. The first stage of the control copies takes one next value of the stream's step control by design, and of the about 240 cells in front of each copy, 129 are shared by two copies or more, 88 of them by all eight. Synthesis also merged the accumulator valid, odd and mode registers and the hold valid register of the lanes that take one control copy (lanes 0, 2, 4 and 6, for example), because they hold equal values. Such lanes never hold copies of one output. The PE hops and chain lanes were not traced.

Control interface:

* The AXI4-Lite ready and valid outputs, ``o_irq`` and the error pulses are gated with ``i_rst_n`` through one gate, so that they are low from the first cycle of a reset. This makes a path from the reset input to these outputs that needs its own timing budget, apart from the reset tree of the flip-flops.

Layer overlap:

* A depthwise tile is issued in TRIPLE within the alert budget behind a ``CONV`` layer, but it streams only once the drain checker's input has moved to the depthwise engine, after the convolution's last tiles have left the array. In ``top/overlap_conv_dw``, whose convolution has a reduction of 576, the first TRIPLE depthwise tile reaches the drain checker 619 to 699 cycles after the alert, in ``top/overlap_dw_span``, with the same reduction, 658 and 698 cycles after it, and in ``top/mode_alert_boundary`` 410 cycles after it. The alert figures count the credit take of a depthwise tile, which the interface defines as its issue.
* The read span of a depthwise tile covers the three input rows of its windows and the columns of a full run of the mode (34 columns at stride 1 and 65 at stride 2 in PERF and DUAL), and its write span a full run of output pixels, whatever the tile's pixel count. A short tile at the end of a row can therefore wait for bytes of the next row that it does not read.
* The depthwise sequencer offers a tile no earlier than the third cycle after it loads the tile into its output register, so that its spans and then the read-after-write check are registered. The fetch queue of two tiles hides this inside a layer, and the 56x56 layer of ``unit/dw`` keeps its 83.7% of peak.
* Behind a ``DWCONV`` layer the tile sequencer hands the feeder no tile until the drain checker's input has left the depthwise engine, two cycles after the engine reports that the depthwise layer's last result has left its drain lanes. The feeder therefore fetches the first operands of the next layer only then, not while the depthwise tiles stream. A tile taken earlier would wait for its release, and a mode change in that window would wait in DRAIN for a feeder that cannot drain. On ``top/overlap_network``, whose depthwise layers are small enough that each tile reads most of its input, the job without ``WAIT`` takes 2,148 cycles.
* The read spans per depthwise tile, and the hold of the feeder behind a depthwise layer, were built before their design review. The review (R27 to R30 in ``doc/design_review.rst``) came after the RTL. R27, R28 and R29 have since been fixed.
* A layer with a residual input waits until the older layer has been written, because the residual address is read from the parameter table and is not known to layer control.
* A layer whose padded row bases wrap below scratchpad address zero (an input within its top and left padding offsets of address 0) reads the whole address space in the read-after-write check, so it always waits for the older layer.
* A tile's read span ends at its highest row base plus the kernel extent, so the bottom and right padding of a layer's last tiles can reach past its input tensor. Such a tile can wait for writes of the older layer that lie just above the input, although it reads none of them. The span starts no lower than ``IN_BASE``, which removes the same wait at the top and left padding.
* A change of the drain checker's input from the array to the depthwise engine waits until the feeder has been empty for 2N + 8 cycles (72 at full size). The figure is a margin taken from the drain timing, not a proven bound. Assertions in ``chw_top`` check in every run that the engine the input does not select drives no result, so a margin that fell short would fail the run rather than lose a result.
* The feeder accepts a tile only while both contexts hold their constants, so a tile of the older layer offered within about 20 cycles of a newer layer's start waits for the newer layer's constants.
* The feeder gates every operand with ``i_release``, not only a layer's first one. The input select never switches while an engine holds a tile, so this costs no cycle, but no assertion checks that at the top level.
* A layer that starts while another is in flight never takes a lower tile mode than the one in use, so that a rewind into the older layer is never replayed in a lower mode. In a chain of layers that all overlap, a fall of the alert, floor or policy level is therefore taken only by the first layer that starts with nothing in flight, a layer with WAIT or the next job.
* Where a layer that asks for a higher tile mode waits to start behind a ``DWCONV`` layer, the depthwise engine cancels that layer's queued last tiles in QUIESCE, and they are computed again in the higher mode. In TRIPLE two PERF tiles of 32 pixels by 32 channels become up to 16 tiles of 16 pixels by 8 channels.
* The command processor reads ``i_issue_done`` from the second cycle after a start or restart pulse. An engine whose issue-done level falls later than that would let a third layer start too early. The compute side's contract fixes this timing, but no assertion in the command processor can check it.
* The completion record of a job aborted by an out-of-range access during a compute layer names the oldest layer in flight, which need not be the layer whose access failed. The scratchpad's range event carries no context, and it reaches the command processor before the poisoned response of an out-of-range read reaches the compute unit's report.
* Only a poisoned weight read of the feeder is tested with two layers in flight (``overlap_faults``). A poisoned read by the depthwise engine is run with one layer in flight (``dw_ecc_double``, where the command processor asserts that the report flags only busy contexts), and the context of a poisoned residual or parameter read in post-processing is checked in its unit test only. Post-processing names the context that was active one cycle before its reader flags the response, which is the reading layer only because the reader drops every response of a read issued before a switch.
* Descriptors read ahead during a self-test pass fill at most the four descriptor slots, so a job whose first layer is its fifth descriptor or later still waits for a bus read.
* Post-processing holds the pixels of one layer context at a time. At each change of context, and at the first tile of a restarted layer, it lets its pipeline empty and repeats its setup steps (row steps, and the residual header for a residual layer) before it takes the next pixel. This costs the 19-stage pipeline and the setup once per layer and has not been measured at the top level. Meanwhile the drain checker holds the next layer's tiles, so with all credits out the array waits too.
* The pooled pending address of post-processing is conservative. It returns to ``OUT_BASE`` for every written tile outside the last channel band, and it steps one pooled row per cycle behind the written tiles, so a chained layer can wait on pooled rows that are already written.

Mode changes:

* After an escalation, DRAIN also waits for the tiles of the old epoch that the feeder still holds, although the drain checker drops them. This lengthens the recovery by up to the rest of one tile and one further tile.
* The sequencer re-tiles only when it sees the new mode in REGROUP, so the first tile of the new mode is offered N/2 + 2 cycles (TRIPLE) or N + 2 cycles (DUAL) after the hold falls. The alert budget includes this time.
* The bound that the command processor asserts for DRAIN, 8 x max(K, 32) + 2,048 cycles, is a generous limit chosen to leave room for feed bubbles, not a proven worst case. It uses the K of the newest layer, although DRAIN can wait for a tile of the older one.
* In a ``DWCONV`` layer the tiles that the depthwise engine cancels on a mode rise are fetched again, so the first tile in the new mode starts to stream only after a fetch of all three input rows. The alert bound counts tile issue, which comes before that fetch.
* Where a job aborts in DRAIN, the command processor pulses ``o_layer_abort`` in the first RUN cycle after it, one cycle later than the state table of the specification suggests. The job ends with the right status.
* ``o_eff_mode`` and ``STATUS.EFF_MODE`` follow a rise one cycle after the state machine has seen it. The specification does not fix this timing.

Safety unit and scrub:

* The self-test bypasses the feeders and their skew lines, the tile sequencer and post-processing. It covers the PE array and the drain checker's compare, vote, hold buffer and verdict logic only.
* With the alert level low, a self-test pass can be requested while a job is queued but not yet taken, and it then runs first. With ``SELFTEST_CTRL.PERIODIC`` set and a short ``SELFTEST_INTERVAL``, passes can hold jobs back for most of the time outside an alert.
* The self-test's preload, lane steering and clear need the pass-active and grant registers to agree, and their agreement is registered in one select register per chain lane and one test and clear register pair per array column and row parity. An upset of one of these registers during a job reaches one copy of the outputs, which the compare and the vote see in DUAL and TRIPLE, and corrupts a PERF job unseen, as an upset of any array register does.
* A result or operand flag that survives the clear step in one PE reaches one drain lane only, and the drain checker starts a tile only where two of its three tile-finding lanes are live, so the signatures do not show it. ``unit/safety`` holds the clear of PE (2, 0) at 0 through a pass, and the pass passes. A clear that misses every PE or a whole column fails the pass. ``make stuck_at`` counts a fault as detected where it changes a PE output, so its figures include such faults.
* The safety unit forms the alert level from the synchronized alert and ``ALERT_HOLDOFF`` by the same rule as the command processor, in a counter of its own. The two copies are not compared.
* The self-test hold slot drives ``first`` and ``last`` with ``valid`` low on the chain lanes. The PE ignores the flags of an operand without ``valid``, but no other unit may read these lanes during a pass.
* The fault-rate level counts fault records, including the records of parity errors, and a write to ``FAULT_WINDOW`` or ``FAULT_THRESHOLD`` discards the count of the current window.
* ``make stuck_at`` starts each netlist from an all-zero state, so a reset input stuck high goes unseen. It counts a PE fault as detected where any output of the PE differs, also in cycles whose drain valid bit is low, which the drain checker ignores, so its PE figure can be above what the signatures catch. A stuck clock line is counted through the flip-flops behind it (detected only where both stuck-at faults of every such flip-flop's output are), which assumes that a flip-flop without a clock edge keeps its value.
* A third bit flip in a poisoned scratchpad word can make it read as a correctable word (16 of the 72 possible flips), which is beyond what SECDED covers.

Scratchpad and memories:

* The bank mapping spreads some pixel pitches badly. In the scratchpad unit test, 32 pixel bases at pitches of 120, 136 and 240 words give 7.39, 7.58 and 6.97 words per cycle on the 16 feeder lanes, below the 8 that both feeders need on average, so layers with these pitches run with feed bubbles.
* A scratchpad read waits in its lane buffer while its bank serves other lanes, so its latency is not fixed. Every client tracks its reads in order, and a client built to a fixed latency would return data to the wrong place.
* The Liberty models of the register-file macros are given at one typical corner only, so ``make synth`` times the hold buffer and the line buffers with typical macro delays inside a slow-corner run.
* The Liberty and LEF files of the register-file macros do not say what the read port gives between reads or when a word is read in the cycle it is written. The simulation models in ``dv/models/`` hold the last word read and return unknown bits for the written bits of such a word. The design never reads a word in the cycle it writes it, and the RAM wrapper asserts this.
* The depthwise line buffer holds four input rows, not two, so that the fetch of the next output row can overlap the last tile of the previous one. It needs 256 Kbit in two register-file wrappers.
* DMA strides are unsigned, so a transfer cannot step backwards through memory, and descriptor fetches take priority over transfer bursts on the read address channel.

Performance and timing:

* The PE's first-flag select follows the accumulator adder, and the self-test preload is an exclusive or into the upper half of a tile's first sum, so neither sits in front of the adder. Before that change, a whole-design run had 876 PE accumulator and shadow inputs under 167 ps behind the first-operand flag.
* The PE now keeps its INT8 product as one wire and selects the INT4 sum behind it, so the INT4 flag of the control hop drives only the product select. Before, synthesis folded the flag into the partial products of one shared multiplier, where the flag and its fan-out tree started the longest path through the adder tree into the product register. Synthesized alone (``make synth SYNTH_TOP=chw_pe``), the PE's latest path by the estimate of the layout ran from that flag to ``prod_r[14]`` with a period of 711 ps before the change, and runs from the weight hop register to ``prod_r[14]`` with 642 ps after it. The PE alone has 862 cells and 109.9 um2 in place of 852 cells and 108.9 um2, with the same 104 flip-flops. No register is added. The area that the change costs inside the array has not been measured apart from the other changes. The whole design grew from 1,800,834 cells on commit 0862dee to 1,842,915 on commit 580f372, 1,860,970 on commit 708fb09 and 1,886,667 on commit 78b4d1c, with the post-processing, PE, DMA and layer control changes together. The PE alone has no endpoint under 167 ps before or after the change (worst slack +793.5 ps and +815.9 ps, from the port ``i_test``). In the whole design (``make synth`` on commits 580f372 and 708fb09) no PE endpoint is under 167 ps.
* Hold repair in layout times the fast corner. On ``chw_ctrl`` with the settings of commit b68b79a, its worst hold slack after global routing (-1.79 ps) equals the BC figure of a timing run outside any make target on the same layout, where WC had +53.6 ps. With those settings hold repair stopped at its buffer limit (a fifth of the cells), because 50 ps of hold uncertainty and ports timed against the ideal clock, 130 ps ahead of the tree, left nearly every register short of hold. The same limit would explain the feeders' earlier misses at BC (-38.9 ps with a 20 ps margin, -9.6 ps with 60 ps), whose logs were not read. The stock flow repairs hold at global routing and not after detailed routing, so the final extraction can take slack back. Before commit f5cde83 it took 10 to 16 ps, and the feeders at N = 4 met hold at BC by only 0.1 ps with the 10 ps margin of commit 98c46ee, and a scratchpad bank by 3.9 ps with 20 ps. On commit a52429e the same builds met it by 16.6 ps and 18.9 ps.
* Hold is timed with 20 ps of clock uncertainty, not the 50 ps of setup (``syn/chw_top.sdc``). No layout has been timed with 50 ps for hold since that change.
* The port clocks of ``syn/chw_top.sdc`` take the midpoint of each unit's own tree as the latency that the SoC delivers. Builds on commits before f5cde83 timed every port against one clock with the late latency of WC and the early latency of BC, so their output hold checks at BC read the WC latency, which is pessimistic by the gap between the corners (46 ps in ``chw_ctrl``, 63 ps in the feeders at N = 4). The DMA write engine alone (``chw_dma_wr``) missed hold at BC in this way at an output (``w_r[126]`` to ``o_m_wdata[93]``, whose check read a latency of 185.1 ps against a BC tree of about 113 ps), by 0.8 ps with a 10 ps hold repair margin on commit 98c46ee and by 2.2 ps with 20 ps on commit e53f8a2, and met with +19.8 ps on commit a52429e. Since commit f5cde83 outputs take the BC latency for both checks, so output setup at WC is pessimistic by that gap instead.
* Sign-off is unit by unit. The wiring between the units and the logic of ``chw_top`` itself are laid out in no build. Neither is the logic of ``chw_dma``, ``chw_spad``, ``chw_dw`` and ``chw_post`` outside their sub-units (run FIFOs, lane buffers, bank selects, lane fan-out), since these units are laid out by sub-units only. Synthesized for layout outside any make target on commit b68b79a, they have 83,795, 100,656, 210,117 and, at N = 4, 124,679 cells. Repeated sub-units are laid out once: one of the 16 scratchpad banks and arbiters, one of the 32 depthwise lanes, one of the two depthwise line buffers, one of the 32 post-processing lanes and one of their 32 pooling units. The PE array, the feeders and the drain checker are timed after placement at N = 4 only, and the full-size design only before placement. Every unit has the same port budgets (500 ps and 50 ps), which are not derived from its neighbours.
* The copy check after layout covers the PE array and the feeders at N = 4 and the depthwise window stream. The depthwise lanes are laid out one at a time, so the copies among them are checked only in the synthesized whole design (``make synth``).
* The top level is no longer laid out, and sign-off is unit by unit. Its last runs at N = 4 (``make pnr`` with ``chw_top:4``, before the depthwise engine was left out of that build) missed timing. Its clock tree reaches 98,464 sinks on a die of 933 um by 933 um through up to 26 levels, with 990 to 1,047 ps of insertion delay at the slow corner and 58 ps of skew, but ``syn/chw_top.sdc`` times every port against the ideal clock at the port. After the clock tree and setup repair, the worst setup slack at WC is -359.4 ps, on reg-to-output paths into ``o_axi_wdata``, and hold repair leaves -875 ps at ``i_axil_wdata`` into ``u_ctrl.w_data_r``. It found 93,332 endpoints short of hold, about as many as the registers with a synchronous reset, whose ``i_rst_n`` arrives with a minimum delay of 50 ps against a clock about 1 ns late, and it stopped at its limit of about 102,600 hold buffers. The run was then stopped by the out-of-memory handler at 6.5 GB, in the clock tree step, as the first top-level run was. ``syn/chw_top.sdc`` now gives the port budgets against a clock with the block's insertion delay, as the SoC's balanced tree delivers it, but the top level has not been laid out with it. Before the clock tree, the worst setup path (-224.4 ps at WC) runs from ``u_spad.u_init.done_r``, which synthesis merges with the sweep's active flag, to the write data pins of all 96 scratchpad macros across the die. Each scratchpad bank now keeps its own registered copy of the sweep's valid and row, so that flip-flop drives 16 bank copies instead of the macro pins. The layout has not been run again since that change, so the slack of the new paths after placement is not known. The reset-to-output paths that an earlier run reported (-388 ps) are not the worst after placement with the 100 ps reset budget, and their own slack has not been read.
* The second of those top-level runs at N = 4 (``make pnr`` with ``SKIP_CTS_REPAIR_TIMING=1`` and ``SKIP_INCREMENTAL_REPAIR=1``, so that hold repair could not exhaust the memory again) resumed from placement and finished detailed routing in 8 minutes at 6.3 GB, but 302 router DRC violations remain (121 metal spacing, 71 shorts, the rest end-of-line and corner rules on M4). 299 of them lie on the left-edge pins of the depthwise line buffer macro at (698.4, 658.2) um, which the macro placer put 2.1 um beside the next one, so that its pins are hemmed in by the neighbour and the supply straps. The 10 um halo that ``syn/macros.mk`` now sets has been tried on the line buffer alone (see "Missed targets"), not in the top level. The final extraction refused the layout for its shorts, so no sign-off slack was written and ``syn/check_pnr.py`` fails on the missing figures. The estimates after global route, with no repair, are -497 ps of setup at WC (``u_dma.u_wr.w_r`` to ``o_axi_wdata``), -214 ps between registers (a scratchpad bank's ``s4_corr_r`` through the read-modify-write data select, the SECDED encoder and the poison select into the macro's write data, about 1.5 ns at WC) and -1,004 ps of hold at ``i_axil_wdata``. The bank now encodes a merged word one stage earlier and registers the code word, and a full write brings its check bits with the request, so every macro input comes from a register through one three-way select. Before placement (``make synth SYNTH_TOP=chw_spad``) the deepest path to a macro's write data went from 15 cells and 909 ps to 5 cells and 777 ps. The layout has not been run again since that change. The equivalence checker, run by ``tools/equiv`` on the routed netlist with a budget of 2,100 s, gave no answer (exit 2) after 35 minutes at 10.5 GB, which counts as a failure. ``syn/check_copies.py`` passes on the routed netlist (48 of 48 groups). Layout removed 1,486 flip-flops that drive nothing at N = 4, among them the depthwise control copies 1, 2, 5 and 6, which drive no lane below 32 lanes, so the check leaves those copies out at N = 4.
* The scratchpad bank's decode stage now also encodes the merged word. Synthesized alone (``make synth SYNTH_TOP=chw_spad``), its path from the registered RAM word through the decoder, the byte merge and the encoder into the stage-4 check bits is 22 cells and 1,051 ps, with +536 ps of slack before placement, where the path into the stage-4 data was 856 ps before the change. The path stays inside one bank, but its slack after placement has not been measured. Before placement, one gate with 80 loads (482 ps of slew) drives the three-way select in front of a bank's macro write data, and its buffering is left to layout.
* The Liberty models of the macros have one corner, so the fast-corner (``BC``) figures of ``make pnr`` time the macros with their only delays.
* The depthwise engine is built for N = 32 only, because its fetch serves 32 lanes over four scratchpad lanes. ``chw_dw_fetch`` stops elaboration with an error in any other build that sets ``ENABLE_DEPTHWISE``, in every tool, so ``make gls`` builds its top level at N = 4 with ``ENABLE_DEPTHWISE`` = 0, and the top-level tests at N = 4 and N = 8 run that build too. The gate-level tests therefore contain no depthwise engine and check nothing of it. ``make pnr`` lays out the engine's sub-units at N = 32. The top-level layout figures at N = 4 above were taken before this change, with the engine built in.
* Post-processing at N = 32 with the placement of narrow tiles was synthesized inside the whole design on commit 9c2dc6c, where it met the clock with 41 endpoints under 167 ps, and on commits f3d0547, 580f372, 708fb09 and 78b4d1c, after the timing changes, with none inside the unit (see the first entry of "Performance and timing"). Outside any make target, the equivalence passes of Yosys proved the new writer and the new residual reader at N = 32 equal to their earlier versions, with the new shift inputs left free, and gave no answer on the whole post-processing unit within 25 minutes. A generic Yosys synthesis of the whole unit at N = 32, before and after, gives the same flip-flops and 1,152,029 against 1,151,015 generic gates (0.09% more), a difference of structure, not of function, as far as the two proofs reach. No proof compares the later timing changes with the earlier RTL. Outside any make target, a Verilator run compared the changed requantization and pooling lanes with their versions of commit eac51ce on 4 million random operand sets, extreme values included, with the pipeline advancing in every cycle, and found no difference. That run is a simulation, not a proof, and it covers neither the writer and its stall nor the entry steppers.
* The gate-level tests of ``make gls`` run the cells without delays, so they check the function of the netlist, not its timing.
* The gate-level run from a random two-state start is slow, because the simulator runs that start at its plain pace. The passing ``make gls`` run on commit 5bf4736 took about 37 minutes of wall time on the shared machine, beside a CI run and ``make regress``, most of it in that start. The gate-level runs have the smoke test only, on the build without the depthwise engine.
* The equivalence checker accepts any value of the netlist where the RTL reference holds an unknown value, wherever synthesis finds reads that the RTL leaves undefined (reads of non-power-of-two FIFOs past their last entry, for example). The top-level build has such reads. The drain checker has them too. The PE array has none, and its proof treats unknowns as free inputs.
* Synthesized alone, the feeder keeps about 40 paths between registers under 167 ps (+84 to +164 ps: the early fetch step register into its next value, the step enable into the walk registers, and the layer constants into the weight-lane addresses), and post-processing none since its timing changes. In the whole design (``make synth`` on commit f3d0547) no feeder path and no path inside post-processing is under 167 ps, in the whole design (``make synth`` on commit 708fb09) only paths into the drain checker's output registers are, and on commit 78b4d1c none is (see the first entry of "Performance and timing"), so the figures of a unit alone depend on its 500 ps port budgets and on the run. Place and route, timing at the fast corner and hold have not been run, so the margin after placement is not known.
* The depthwise engine alone (``make synth SYNTH_TOP=chw_dw`` on commit 4e2ea8d) meets the clock with +166.3 ps of worst slack, and its one endpoint under 167 ps is a span extent register of the sequencer, from the layer configuration input under the 500 ps port budget. In the whole design (``make synth`` on commits 0862dee, 580f372, 708fb09 and 78b4d1c) no register of the depthwise engine and no path from it is under 167 ps, where the run on commit 9c2dc6c had four registers of the sequencer under 167 ps (+155.0 to +162.2 ps) and 54 paths from the engine's stride flag into layer control.
* The first depthwise tile of each output row takes 33 cycles, because it loads two columns before its first pixel, and a row's last tile takes 32 cycles whatever its pixel count, so a 56-pixel row takes 65 cycles. Stride 2 is limited by the fetch of two new input rows per output row.

Verification:

* The cover points of the mode state machine's transitions into RUN in ``dv/coverage/chw_cov_cmd.sv`` (``c_mst_quiesce_run``, ``c_mst_drain_run``, ``c_mst_regroup_run`` and ``c_mst_resume_run``) do not require the sampled reset high. In the simulator a sequence that starts at the edge that samples a one-cycle reset low reads the state from before the reset, and the state is RUN at the next edge, so ``top/mode_reset`` and ``top/mode_reset_r1`` can hit them without a transition. Whether Verilator, which counts them in ``make coverage``, does the same has not been checked. The matching cover points inside ``chw_cmd_mode`` now require the reset high.
* The PE's assertion that a shadow load never meets a draining result fires when a fault is injected into a last flag, so fault-injection runs on the control flags must disable it.
* The build without TRIPLE, INT4 and the depthwise engine runs a subset of the top-level tests (``min/`` in ``dv/tests.list``). Fault injection, the alert tests, pooling and residual sweeps run on the default build only.
* ``mode_rise_rise`` and ``mode_last_tile`` aim events at single-cycle states by cycle counts measured in an earlier run of the same job. Where the design's timing moves between runs, such a test can miss a state, and it then fails with a message that names the state it never met. ``mode_alert_last_drain``, ``mode_alert_boundary``, ``selftest_push_start`` and ``overlap_faults`` aim instead from an event that they watch in the same run (the first result of a tile on the drain lanes, a tile start at PE (0, 0), the placement of a poisoned word), and check the landing through a probe. The mode tests stop the scrub through ``SCRUB_INTERVAL`` alone, so while the alert level is high it still runs every ``SCRUB_INTERVAL_ALERT`` cycles (64 from reset) and can move feed timing by a few cycles. ``selftest_push_start``, which uses a step measured under the alert in a later round, stops that scrub as well.
* ``mode_skew_flush`` flips data bits of the feeder's chain and skew registers only. A flipped flag in a chain register at the array's input reaches a PE in the REGROUP cycle itself, before the flush acts, and the feeder asserts that a flush finds bubbles only.
* ``scrub_partial`` cannot aim a partial write at the cycle of a scrub write-back. It runs many partial writes into scrubbed words at the shortest interval and checks the stored data only.
* ``fault_rate`` raises DUAL tiles to TRIPLE only. PERF tiles mismatch only on a parity error, which ``mode_parity_escalate`` plants through the chain and skew register probes.
* The mode, self-test and scrub tests find the scratchpad banks by the shape of their RAM wrappers and the feeder's registers by an instance path that contains ``feed``.
* The scratchpad unit testbench takes the cycle and row of each scrub grant from the design, to place the scrub in its own model of the words. It checks every sweep for its words, its length and the wait of each scrub access, but not the order in which a bank takes queued words and sweep steps.
* ``dw_fault_inject`` and ``dw_replay`` cannot tell an idle depthwise lane register from a busy one, so their counts include flips that landed where no operand was held.
* ``feed_mode_flip`` turns off the monitor assertions that a chain lane carries one tile in one mode and that a PE accumulates operands of one tile and mode, from its first flip to the end of the test, because an upset of the route mode register breaks both on purpose. The other mode and tile monitors stay on.
* ``dw_stream_flip`` turns off the depthwise assertions that the start lanes agree and that the pixels of a pair come one cycle apart, because an upset of one control copy breaks both on purpose. It flips one bit per job in a random cycle in which the stream runs a tile, and flips of fields that the step does not use, such as the pad value away from the padding, count as flips without an effect.
* The overlapped cases of ``unit/dw`` run the same layer into both contexts with another output base, so a mix-up of the two contexts' input constants is seen only through the output addresses. Two different layers in flight are left to the top-level tests of layer overlap.
* The drain checker's capture stage asserts that no tile arrives between two row steps of the tile it drains. A tile that arrives less than N cycles after the previous one, on a row step cycle, shows only where it makes two column pairs of one hold buffer RAM write together.
* ``unit/drain_array`` never makes a tile uncorrectable and never aborts. Its sequencer model replays a position that has failed twice in the position's own mode, where the system would replay it in TRIPLE, so it plans no upset on that replay, and a third failure would leave the checker dropping every tile until an abort that the testbench does not give. The testbench checks that no uncorrectable tile occurs. An escalated replay in TRIPLE, with its narrower tiles, is not run in this testbench.
* ``unit/drain`` judges each tile at its verdict and raises a context's epoch floor while a tile of that context waits for its compare, for its tag or, after a failure, for the verdict of its replay (see the test plan). The raises are aimed more than 4 cycles before every verdict that they decide, so the cycle in which the checker compares an epoch with its floor is not pinned down more closely than that. The floors rise as a restart and a rewind raise them, and a depthwise cancel is not run as a case of its own. The random phases keep both floors half the epoch range behind the sequencer, where they drop nothing.
* ``unit/drain`` aims its parity-error cases at the tag, since the checker judges a tile with a parity error as soon as its tag is present and the tile is the oldest, before its results arrive (see "Verdicts" in ``doc/microarchitecture.rst``).
* In a fault-free pass every tile of sub-passes 2 and 5 mismatches in its first row, so its fault record names row 0, column 0 and 15 further mismatches, and these two signatures hold only fault words. They are the same with and without INT4 tiles and did not change when the clear step moved the generator states of tiles 16 to 95. The compare and the vote of the rows after row 0 are therefore never seen to find a mismatch in a pass. Sub-passes 1, 3 and 4 show that those rows compare equal and vote one copy down.
* ``selftest_ctl_flip`` turns off ``a_no_job_tile_in_selftest`` of ``chw_top`` from the falling edge of each flip of pass-active or of the grant for two cycles, because a job tile meets the flipped register on purpose. It flips each of the three registers in five jobs of one layer, once per job at a random cycle, which samples the cycles of a job rather than covering them.
* Self-test tags carry an epoch that counts the tiles of the pass and so takes every value. While a pass runs, ``chw_top`` therefore drives both floors half the epoch range behind the newest self-test tag instead of the floors of layer control.
* The overlap cases of ``unit/tileseq`` run chains of layers in PERF only. Mode rises with two layers in the sequencer are exercised only by the top-level tests.
* ``unit/post`` models the scratchpad's write lane buffers with two entries and random grants. ``unit/spad`` checks that ``o_pwr_grant`` follows the same rules against its own model of the lane buffers (a ready only with a free entry of two, a grant only for a buffered write, oldest first, one grant per write), so the two unit tests rest on one reading of the specification. Post-processing and the scratchpad run together only in the top-level tests.
* The ``slice`` proof cuts the feeder's spacing counters free and assumes instead that the last operands of two tiles are at least 12 cycles apart. The ``modes`` proof shows that the feeder keeps 32 cycles, so the assumption holds, but the two proofs are joined by hand. The ``slice`` proof also assumes that no tile is offered after an abort until the slice is idle, which ``chw_cmd`` does by holding the next layer until the compute units are idle. No assertion checks that rule.
* The ``modes`` and ``slice`` proofs assume that ``o_chain_empty`` stays high from the end of DRAIN to the flush, which only the simulation assertion in ``chw_top`` checks.
* The mode checkers bound into ``chw_top`` stop until the next reset once a test flips a bit in a PE or chain lane register, so the fault injection tests check the mode of no tile after their first flip. The self-test's operands and the depthwise engine's results are followed only as coming from outside the slice, so their modes are not checked there. The top-level check that a tag carries its tile's issue mode names a tile by its context, epoch and the low three bits of its tile number, so two tiles in flight with the same name would be confused.
* The simulator does not report the hits of the ``cover property`` statements in ``chw_cmd``. The ``unit/cmd`` testbench counts the states and transitions itself and fails if one is never reached.
* At N = 4 the top-level tests run ``smoke``, ``int4_odd``, ``residual``, ``pool``, ``raw_int32``, ``modes`` and ``padded_s2_narrow``, and at N = 8 ``smoke``, ``int4_odd``, ``modes`` and ``padded_s2_narrow``. The check of ``padded_s2_narrow`` that the last tile is a partial TRIPLE tile counts 16 pixels and channels as a full tile, the size at N = 32, so at N = 4 and N = 8 it holds for any TRIPLE tile. ``residual`` and ``pool`` at N = 8 and ``smoke`` at N = 16 have each passed once outside the test list. ``unit/post`` runs at N = 32 only, so the placement of a narrow tile's channels within its word is tested at the top level alone.
* ``make coverage`` runs the tests marked ``--random-init`` with every variable of the Verilator model drawn at random, testbench included, where the simulator randomizes only the named module.
* ``make coverage`` runs the 27 tests of ``dv/coverage/tests.txt``. In the two-core CI run on commit 94566a6 it reached 96.8% of the default build's lines (4,859 of 5,021) and 94.8% of its branches (2,042 of 2,153), and 96.9% (3,973 of 4,101) and 94.8% (1,716 of 1,811) of the reduced build's, and hit every cover point that is not waived. In the run on commit 7a4f0d5, whose subset also held ``unit/ctrl`` and ``unit/drain``, the transitions ``c_mst_drain_regroup_layer_replay``, ``c_mst_drain_run``, ``c_mst_quiesce_run``, ``c_mst_regroup_run`` and ``c_mst_resume_quiesce`` were hit by ``unit/cmd`` alone, the three self-test outcomes by ``unit/safety`` alone and ``c_scrub_corrected`` by ``top/scrub_correct`` alone, and every point that ``unit/drain`` hit was also hit by another test of the subset. The reduced build is compiled at ``-O0`` (``COVERAGE_OPT_REDUCED``) and the default build at ``-O1``. The figures of the next entry, over every test of the list, come from the last run without a subset.
* ``make coverage`` ran on commit 335f42f in a fresh clone on 8 cores with ``TEST_TIMEOUT`` at 1,800 s, after ``.ci/run`` had run the installs, ``make lint elab``, ``make test`` and ``make formal`` in the same clone on commit 158ac77, whose RTL and tests are the same. It took 1,844 s of wall time (8,576 s of processor time in 39 testbench builds and 5,920 s in 156 tests). The default build reached 99.6% of its lines (5,001 of 5,021) and 98.9% of its branches (2,129 of 2,153), the reduced build 99.6% (4,083 of 4,101) and 98.9% (1,791 of 1,811), and every one of the 46 cover points that are not waived was hit, the fewest times ``c_mst_regroup_run`` (3), ``c_mst_quiesce_run`` (5) and ``c_mst_resume_quiesce`` (6). The safety unit has the lowest figures (97.2% of lines, 94.6% of branches). The run failed on ``unit/drain_floor_n4`` alone (see "Failing tests"), and a report of the same run's coverage files (``dv/coverage/run --report-only``) on commit 321a534, which lists that failure, passed. An earlier ``.ci/run`` on commit 158ac77, with ``TEST_TIMEOUT`` at 900 s, was stopped after ``top/fault_inject`` ran into that time-out in Verilator while every core was busy; it passed in 601 s of wall time (264 s of processor time) in the later run.
* ``top/modes_n4`` runs in a shorter form in the coverage run (``dv/coverage/shortened``). It gives the alert layer of its last case 8x8 outputs instead of 24x24, because the full layer takes about 2.7 million cycles at N = 4, which Verilator did not finish within a time-out of 900 s. The shortened form checks every layer that it runs against the model. ``top/modes_n4`` is not in the coverage subset (``dv/coverage/tests.txt``), so the shortened form applies only where ``dv/coverage/run`` runs the whole list.
* With ``chw_pe`` kept out of inlining and the C++ compiled at ``-O1``, ``top/smoke`` took 9.7 s of processor time (54 s at ``-O0`` with every PE inlined) and ``top/cin_small`` 28.5 s. The two changes were measured together, not apart, and ``-O2`` and the ``--x-assign`` setting were not measured. Keeping the PE out of inlining does not share code between PEs, because Verilator still writes each instance's logic as its own functions.
* Under Verilator the PE and keep-register probes deposit a flip by writing the register directly, and under the simulator by a force that is released at once. Both leave the flipped value until the register's next clocked update. The simulator runs of ``top/fault_inject``, ``top/replay_escalate``, ``top/dw_stream_flip``, ``top/mode_replay_regroup`` and ``top/mode_skew_flush`` pass with the deposits written this way. In Verilator only ``top/replay_escalate`` has run of these, and it draws other random layers there, so the two ways have not been compared on the same flips.
* ``unit/ctrl`` skips its two counter saturation cases in Verilator, because they force the counters inside ``chw_ctrl_count``, so the saturating arms of the counters reach the coverage count only through other tests.
* The cover points of ``dv/coverage`` count hits from every test, so a point reached only in a unit testbench (for example a scrub outcome in ``unit/spad``) was checked against that unit's model, not the top-level model. ``c_replay_mismatch`` counts the escalation pulse of the drain checker, which the second mismatch of a tile raises, and ``c_weight_double_error`` counts a poisoned read of a weight lane, not the abort that must follow it.
* ``fault_inject`` leaves the fault-rate level at its reset settings (``FAULT_WINDOW`` 65,536 cycles, ``FAULT_THRESHOLD`` 0x0804), so after eight mismatched tiles in one window its DUAL layer runs in TRIPLE and the later DUAL flips are voted, not compared. The same held for ``dw_fault_inject`` and the first DUAL shards of ``make fault_campaign``, in which 8 of 104 flips per shard met a DUAL tile. Both campaign tests now write ``FAULT_WINDOW`` to zero first.
* ``dv/test_times.tsv`` holds processor times measured on two cores. The tests of the fast list have the times of the ``make test`` stage of the two-core CI run on commit 94566a6 (``taskset -c 0,1``, two tests at a time beside ``make formal``), 13 tests that the earlier fast list held have those of the same stage on commit 7a4f0d5, and the other 64 tests were run one or two at a time on two other cores of the shared machine (``taskset -c 6,7``) on the same RTL and tests while the machine held a load average between 8 and 35. All 162 of these runs passed, so every test of ``dv/tests.list`` has passed on two cores, though not in one ``make regress`` run. A test without an entry is started ahead of all others.
* Every top-level test of one file list and build option set shares one build key in the simulator's cache, and ``make test`` runs the shortest test of each key first, so that the key is compiled once. The simulator still compiles further code for each test that it has not run before, and adds it to the cached entry. On a warm entry ``top/smoke`` took 4 s of processor time, but ``top/err_load`` after ``top/smoke`` took 33 s, and once the entry had grown past 367 MB the simulator replaced it with a marker file and compiled the whole testbench again in every later run (27 to 32 s for ``top/smoke``). In the two-core CI runs a top-level test of a few thousand cycles took 25 to 30 s of processor time, most of it in this compile, so the fast list holds fewer top-level tests rather than shorter ones.
* CI runs the fast list (``dv/tests_fast.txt``), and the other tests of ``dv/tests.list`` run in ``make regress`` only: the soak tests, the full forms of the random and fault-injection tests, the other placements of the target layer, most mode, self-test, scrub, overlap and depthwise tests, and the default-build tests that the fast list runs at N = 4 or N = 8. "Test lists" in ``doc/testplan.rst`` names each of them with the tests of the fast list that keep its feature in CI. Of these, ``top/smoke``, ``top/int4_odd``, ``top/pool``, ``top/queue_full``, ``top/padded_s2_dual``, ``top/mode_parity_escalate``, ``top/scrub_correct``, ``top/dw_replay``, ``top/dw_padded_s2_narrow`` and ``min/err_load`` still run in CI, in Verilator, in the coverage subset.
* ``wait_record`` does not check the interrupt of a record that was already queued behind another when it cleared ``IRQ_STATUS.JOB_DONE`` and ``JOB_ABORT``, because that clear takes the bit of every record in the queue. It counts such records from the completion queue level that it reads after the clear, which also counts a record that arrives between the clear and the read, so that record goes unchecked as well.
* The default cycle watchdog of the top-level testbench (2,000,000 cycles) was set from the estimated length of the nine ``perf_target`` placements (about 340,000 cycles), not from a measured count of every test. Only ``top/smoke``, the ``perf_target`` tests, ``top/overlap_random_s2`` and ``top/overlap_chain`` carry limits of their own. ``top/overlap_chain`` ends near cycle 24,500 and has a limit of 75,000, so that a mutant that stalls it (mutant 43) meets the watchdog sooner.
