Design review
=============

The architecture was reviewed before any design work, and again wherever later work changed it, by reviewers who saw only the requirements and the architecture and worked concrete cases through it. Findings R31 to R33 came from reading the landed RTL, its documents and its CI. Each row gives the failing case, its severity, the fix or the reason for none, and the test or run that covers it.

.. list-table::
   :header-rows: 1
   :widths: 4 30 6 30 30

   * - Id
     - Failing case
     - Severity
     - Fix
     - Cover
   * - R1
     - An alert during a PERF tile re-tiles the band from the retire point, so a tile still in flight retires in PERF and again in the new mode, and its outputs are written twice.
     - high
     - Separate issue and retire cursors. A mode rise re-tiles from the issue cursor, and only a rewind goes back to the retire cursor, with a new epoch.
     - ``unit/tileseq`` (rises at random tiles, exactly-once count per output), ``top/alert`` (pooling and residual layers included), ``top/dw_escalate`` and ``top/padded_s2_narrow`` with the exactly-once and single-mode monitors, and the ``modes`` and ``slice`` proofs of ``make formal`` (no tile in two modes at N = 4)
   * - R2
     - With raw INT32 output and K = 32, post-processing needs 128 cycles per tile while tiles arrive every 32, so an unthrottled hold buffer overflows.
     - high
     - Issue credits for downstream tile slots, returned once per tile.
     - ``top/raw_int32`` and ``top/raw_int32_n4`` (INT32 and residual layers with K = 32 beside a ``LOAD``, exactly-once monitor), ``unit/tileseq``
   * - R3
     - A scrub write-back can overwrite newer data, and a partial write can hide a double-bit error under a fresh code.
     - high
     - Locked read-modify-write and read-correct-write. A merged word over an uncorrectable read is stored with a double-error syndrome folded into its check bits.
     - ``top/ecc_partial_double`` (a double-bit weight word, a ``LOAD`` of 1 to 7 bytes into it, then a layer that reads it and must abort with ``POISON`` and the word's address), ``unit/spad`` (the scrub racing every client, a double flip then a partial write then a read that must return poison, double-bit words found by the scrub), ``top/scrub_double`` and ``top/ecc_double``
   * - R4
     - Depthwise TRIPLE has no lane assignment, and a mid-layer alert cannot fit 16 channels in three copies.
     - medium
     - TRIPLE uses lanes m, m+8 and m+16. Sub-banding allows two or four sub-bands.
     - ``top/dw_escalate`` (PERF to TRIPLE and DUAL to TRIPLE in mid-layer, 8-channel TRIPLE sub-bands), ``top/dw_alert``, and the regroups of ``unit/dw``
   * - R5
     - A reset in mid-burst leaves the far end expecting beats.
     - medium
     - The AXI ports reset with the interconnect, and ``CTRL.STOP`` quiesces the block before a software reset.
     - ``unit/dma`` (``STOP`` then reset, reset in mid-burst, a descriptor fetch in the first cycle after reset), ``top/reset_mid``, ``top/stop_idle``, ``top/mode_reset`` and ``top/selftest_reset`` (reset with the memory model reset alongside, ``ID`` read in the first cycle after it)
   * - R6
     - Four read lanes per feeder hold the target layer at 80 to 84% of peak.
     - high
     - Eight read lanes per feeder, prefetch, and feed bubbles instead of lost data.
     - ``top/perf_target`` (nine placements of inputs and weights), ``unit/feed``
   * - R7
     - Self-test sub-passes each budgeted 4,096 cycles exceed the target.
     - medium
     - One pass is the whole sub-pass sequence.
     - ``top/selftest_clean`` (a pass of at most 4,096 cycles), ``unit/safety`` (a clean and a timed-out pass against 4,096 cycles), ``make stuck_at`` (coverage of the whole pass on the PE and voter netlists)
   * - R8
     - The alert latency budget leaves out the feeder's buffered bytes and stalls.
     - medium
     - Fetched words carry their mode, and the budget counts a tile time as the layer's own issue interval.
     - ``top/alert`` (alert to first TRIPLE tile, including an alert in the last drain cycle), ``top/mode_alert_last_drain``, ``top/dw_alert``, ``unit/cmd``, ``unit/tileseq``
   * - R9
     - Small channel counts starve the activation feed.
     - medium
     - Array-wide feed bubbles with a valid bit.
     - ``top/cin_small`` (``C_IN`` 1, 3 and 12, and 7x7 stride 2), ``unit/feed``
   * - R10
     - A bank hash of four upper bits puts large pixel pitches into one to four banks.
     - medium
     - Bank = w[3:0] ^ w[7:4] ^ w[11:8] ^ w[15:12].
     - ``unit/spad`` (feeder read rate over pixel pitches of 8 to 256 words), ``unit/feed`` (bubbles of the target layer over pitches of 8 to 256 words), ``top/perf_target``
   * - R11
     - Chain lanes that carry the same byte have identical inputs, so synthesis merges their registers and one flip corrupts two copies of a TRIPLE output.
     - high
     - Every chain lane, skew stage and PE operand hop register is a ``chw_keep_reg`` instance that synthesis must keep.
     - ``make synth`` and ``make pnr`` (``syn/check_copies.py`` on the synthesized top level and on the routed array, feeder and depthwise stream), and the ``copies`` proof
   * - R12
     - Tiles discarded after a mismatch never return their credits, so repeated replays hang the layer.
     - high
     - The drain checker returns one credit per tile, on consumption or on discard. The credits are refilled only while the compute units are idle (R23).
     - ``unit/drain``, ``unit/drain_array`` (every credit back at the end), ``unit/tileseq``
   * - R13
     - A second mode rise inside a split band loses the first restart pixel, so outputs are skipped or written twice.
     - high
     - A restart pixel for the pending half of a split band, saved with both cursors.
     - ``unit/tileseq`` (second rise inside a split band, rewinds to a cursor with a pending half)
   * - R14
     - A fixed reserved check byte is a valid code for some data, so about 28% of poisoned words read back as clean or corrected.
     - high
     - Fold a fixed double-error syndrome into the fresh check bits of the merged word.
     - ``unit/spad`` (double flip, partial write, read returns poison)
   * - R15
     - An alert that rises after a layer's last tile has been handed over, with the next layer of the job queued behind it, is taken by the next layer, which starts only when every tile of the layer has been written. For two copies of a resident 1x1 layer of 16x16 outputs with 32 input and 32 output channels (K = 32, a tile time of 32 cycles) in one job, an alert one cycle after the first copy's last tile gives the first TRIPLE tile 199 cycles later with INT8 output and 603 cycles later with INT32 output, against a budget of 132. The interface states the bound without an exception for this case.
     - high
     - Layers overlap: the next compute layer starts issuing once the previous one has issued its last tile, so an alert after the last tile is taken by a layer already in flight (see R22 to R26).
     - ``top/mode_alert_boundary`` (two 1x1 layers with K = 32, alert one cycle after the second layer starts, with INT8 and INT32 output in the first)
   * - R16
     - The interface takes a tile time as max(K, 32) cycles plus feed bubbles, which leaves out the wait for issue credits. In the same 1x1 layer with INT32 output, post-processing takes 128 cycles per PERF tile, so each tile waits for a credit. An alert 0 to 3 cycles after the fifth tile is handed over gives the first TRIPLE tile 148 to 152 cycles later, against a budget of 132. R8 meant the tile time to be the layer's own issue interval, which is 128 cycles here.
     - medium
     - The interface takes the tile time of a paced layer as its steady issue interval, credit waits included, and the alert tests compute their budget from it.
     - ``top/mode_alert_boundary`` and ``top/overlap_paced`` (paced layers, bound from the steady issue interval)
   * - R17
     - A self-test pass holds every job back until it ends. Where ``SELFTEST_CTRL.START`` is written with no job running, a job with one layer is pushed 10 cycles later and the alert rises as the push completes, the first TRIPLE tile comes 3,376 cycles after the alert, against a budget of 132.
     - medium
     - An alert rise, or a queued job while the alert level is high, abandons the pass, which clears the array and the drain checker directly (R25, R26).
     - ``top/selftest_abandon`` (hand-back within 16 cycles, first TRIPLE tile against 132 cycles), ``top/selftest_clear_step``
   * - R18
     - The interface says that DRAIN waits for the tile being fed and at most one further tile. The depthwise engine holds a streaming tile and a queue of two more, fetched or being fetched. In a DUAL ``DWCONV`` layer inside a row pass, the stream starts tile A in cycle c while tile B waits fetched, the fetch unit takes tile C in cycle c + 1, and the rise is seen in that cycle. DRAIN then waits for three tiles of 32 steps, about 96 cycles and the lane pipeline, where the alert budget allows the rest of one tile and one further tile.
     - low
     - In the first cycle of QUIESCE the engine cancels the tiles that have not started to stream, returns their credits and issues them again in the new mode, so DRAIN waits for the streaming tile only. The interface gives the DRAIN bound of a ``DWCONV`` layer in "Mode changes". The intake of two waiting tiles is kept for the throughput of the depthwise engine.
     - ``top/dw_alert`` (alert while tiles wait fetched, from PERF and DUAL at stride 1 and 2, first TRIPLE tile issued against one tile time plus 100 cycles), and the cancels of ``unit/dw``
   * - R19
     - The scrub's longest sweep, 6,144 x max(I, 42) cycles, does not hold for I below 43. A step starts in cycle S, a corrected read queues a word of the bank in S, and the queued access is requested in S + 2 and granted in S + 21 after its longest wait of 19 cycles. The step's own access is requested in S + 23 and granted in S + 42, its pending bit clears in S + 43, and the next step cannot start before S + 43. Where every step meets this, a sweep at I = 16 takes 6,144 x 43 = 264,192 cycles, against the stated 258,048.
     - low
     - Fixed in the specification: the longest step period is 43 cycles and the longest sweep 6,144 x max(I, 43) cycles.
     - ``unit/spad`` and ``top/scrub_sweep`` check the 43-cycle bound
   * - R20
     - The interface's "Scrub schedule" section says that the scrub reads one word every ``SCRUB_INTERVAL`` cycles, while its "Scrub" section scrubs one row of all 16 banks per interval. At the reset value of 1,024 the first gives a sweep of 100,663,296 cycles and the second 6,291,456, so a test of ``SCRUB_SWEEPS`` cannot be written from the specification alone.
     - low
     - Fixed in the specification: "Scrub schedule" and the register table give the interval as the time between steps of one word of every bank.
     - ``top/scrub_sweep`` (sweep length at the set interval)
   * - R21
     - In PERF and DUAL the depthwise engine drives two of the three drain lanes that the drain checker votes on to find a tile, (0, 0) and (0, 1), from one MAC lane, lane 0, whose even and odd pixels travel as one pair with one mode field through its delay line. One flipped bit of that mode field while the pair of pixels 0 and 1 of a tile is in the delay line (``g_dw.u_dw.g_lane[0].u_lane.line_r``) removes both from the PERF or DUAL tap, so only lane (1, 0) is live and the vote finds no tile. The checker then pairs the tile's tag with the next tile's results, which are written to the wrong pixels in DUAL as in PERF, because the copies still agree.
     - medium
     - Each pixel of a delay line pair has its own valid and mode bits, from the hold register for the even pixel and the result register for the odd one. The stream's step control has one copy per lane quarter and lane parity from the fork on, so lanes 0 and 1 and the copies of one output never share a control register.
     - ``unit/dw`` (``upset_even_mode`` and ``upset_odd_mode`` flip either pixel's mode in lane 0's delay line in DUAL and expect the tile found with one result missing), and ``top/dw_stream_flip``
   * - R22
     - With layer overlap, a ``CONV`` layer and a ``DWCONV`` layer in flight at once send results into the one drain checker out of order or in the same cycles. ``CONV`` A with K = 576 issues its last tile, ``DWCONV`` B starts, and B's first tile reaches the checker about 170 cycles later while A's last tile arrives about 650 cycles later. The reverse order (``DWCONV`` then a 1x1 ``CONV`` with K = 64) overlaps too. Results are paired with the wrong tag or lost, or the checker waits for ever.
     - high
     - The engine of the issuing layer may fetch ahead, but it releases its first results into the drain checker only after the retiring layer's last tile has entered it, with the checker's spacing between tiles. A depthwise cancel is a rewind that also drops younger tiles.
     - ``top/overlap_conv_dw`` and ``top/overlap_dw_conv`` (chained without ``WAIT``, alert at the boundary, exactly-once scoreboard)
   * - R23
     - Issue credits refilled at every layer start over-subscribe the hold buffer once layers overlap. ``CONV`` A has every credit out at its last issue, B starts and its sequencer refills, so B issues ``HOLD_SLOTS`` more tiles, and a ``DWCONV`` B has credits of its own as well. B's results overwrite A's slots or the issue history overflows.
     - high
     - One credit pool serves both sequencers. It is filled only when the compute units are idle (reset, job start, the end of an abort), never at a layer start.
     - ``top/overlap_paced`` (raw INT32 output followed by a layer without ``WAIT``), ``top/mode_alert_boundary``, and ``a_credit_bound`` of ``chw_layer_ctl`` (credits in use never exceed the hold buffer's slots) in every test
   * - R24
     - A ``CTRL.LAYER_REPLAY`` restart of the issuing layer through the global compute abort tears down the retiring layer. A with 2x2 max pooling has three tiles in flight while B issues. The alert restarts B, the abort drops A's tiles, A's last pooled rows are never written, and B's tiles wait on the read-after-write check for ever. Clearing all pooling state also corrupts A's open rows, and the abort window alone is longer than the 100-cycle margin.
     - high
     - The restart is a rewind of B to its first tile that drops only B's tiles by epoch and clears only B's pooling state. No global abort is used for a restart.
     - ``top/mode_alert_boundary`` (``LAYER_REPLAY`` while a pooled layer retires, figure against the bound) and ``top/overlap_layer_replay``
   * - R25
     - A self-test requested during an alert blocks every job until the alert ends. With the alert high and periodic self-test on, J1 runs and J2 waits. The request blocks job taking and the pass may start only with the queue empty, so neither runs for the whole alert. A job pushed in the pass's start cycle waits a whole pass.
     - high
     - While the alert level is high a request never blocks jobs, a pass starts only with no job queued or running, and any cycle with a queued job abandons the pass, its start cycle included.
     - ``top/selftest_alert_periodic`` and ``top/selftest_push_start``, and ``unit/safety`` (no job block and no pass start under the alert level while a job is queued or running, and an abandon by a job queued in the first cycle of a pass)
   * - R26
     - Abandoning a pass through the drain checker's abort window cannot hand the array back in time. A pass runs and a queued job starts with K = 27 (bound 132 cycles): 4 cycles to synchronize and abandon, 104 cycles of abort window, then the descriptor read over the bus and 18 cycles to the first tile, about 140 cycles plus memory latency.
     - medium
     - An abandon clears the PE accumulator, shadow and drain registers and the drain checker's slots directly, within 16 cycles. The command processor reads the queued job's first descriptors during the pass.
     - ``top/selftest_abandon`` (alert during a pass with a job queued, figure against the bound)
   * - R27
     - Behind a ``DWCONV`` layer the tile sequencer issues no tile until the drain checker's input has left the depthwise engine, so an alert that rises as the depthwise layer's last tile starts to stream is taken by the next layer only after that tile has drained and the 2N + 8 quiet cycles have passed. ``DWCONV`` A (3x3, stride 1, 32 channels, 16x32 outputs, one tile per output row) is followed without ``WAIT`` by a 1x1 ``CONV`` B with 32 input channels (K = 32, a tile time of 32 cycles, bound 132). In cycle t A's last tile starts to stream with no tile queued behind it, and the alert rises. QUIESCE finds no tile to cancel and DRAIN ends at once, because the feeder holds no tile, so B's first TRIPLE tile is generated by about t + 25. A's last tile takes 33 stream steps, 5 cycles of lane pipeline and 40 cycles until its last result has left the engine (about t + 78). The select moves to the array 72 cycles later, and the feeder takes B's tile at about t + 152, some 20 cycles over the bound. An alert in roughly the first 20 cycles of that stream misses. An earlier one finds A's last tile queued, cancels it and is met by its TRIPLE re-issue. These figures are worked out from the documented timing and were not simulated.
     - medium
     - Where the select leaves the depthwise engine, it waits only for one registered cycle of the engine's ``o_chain_empty``, which rises after the last result has left the drain lanes. The array's first result reaches the checker at least max(K, 32) + 3 cycles after its first operand is released, which keeps the N-cycle spacing. The 2N + 8 gap stays where the select leaves the array, whose ``o_chain_empty`` rises before its last results have drained, and assertions in ``chw_top`` check in every run that the engine the select does not name drives no result. The hold of the sequencer itself stays (R30).
     - ``top/overlap_dw_alert_stream`` builds this case and raises the alert 0, 5, 10, 20 and 40 cycles after the start of the last depthwise tile's stream, with no tile queued, each against the bound of 132 cycles
   * - R28
     - The read span of a depthwise tile starts at its first window position with the padding included, while an array tile's span starts no lower than ``IN_BASE``. A padded ``DWCONV`` layer whose input lies just above the older layer's output therefore holds the first tiles of its first two output rows until the older layer has been written. ``CONV`` A (3x3, 64 to 32 channels, 8x16 outputs, K = 576, four tiles, INT8) writes X to X + 4,095 with ``OUT_PITCH`` 32 and ``OUT_ROW_PITCH`` 512. ``DWCONV`` B (padding 1, 32 channels, its own 8x16 input) reads from ``IN_BASE`` = X + 4,096 with the same pitches. Its first tile's span starts at ``IN_BASE`` - 512 - 32 = X + 3,552, in row 6 of A's output, which A's last tile writes. The feeder takes A's last tile in cycle c, B starts and the alert rises in c + 1. B's first TRIPLE tile is formed after REGROUP but cannot take its credit until A's last tile has been fed (until about c + 608), drained and written, about c + 690. That is against 133 with the depthwise tile time of 33, and over A's own tile time plus 100 (676) as well. Without the alert B loses its overlap with A in the same way. These figures are worked out from the documented timing and were not simulated.
     - medium
     - The depthwise sequencer starts the span at the higher of the first window address and ``IN_BASE`` where the tile's first window position is padded, as for array tiles, because a padded position reads no byte. The compare is made in the registered span cycle beside the span's adder. A layer whose padded origin lies below address zero keeps reading the whole space. The fetch unit reads no word for a padded row or column, as the microarchitecture states, and an assertion in the sequencer checks where the span starts.
     - ``top/overlap_dw_span`` builds this placement. With both layers at ``MIN_MODE`` TRIPLE the depthwise layer's first tile must take its credit while bytes of the convolution's output are still unwritten, and with the alert 1 and 41 cycles after the boundary the figure must meet 133 cycles. ``unit/dw`` checks every tile's spans.
   * - R29
     - With ``CTRL.LAYER_REPLAY`` set, REGROUP restarts the issuing layer on every rise, except where DRAIN ends with a layer start waiting for the new mode, which then starts instead. Behind a ``DWCONV`` layer the start cannot be taken when DRAIN ends, because the depthwise engine cancelled the layer's queued last tiles in QUIESCE and issues them again only after RESUME. As the rules are written, REGROUP then restarts the depthwise layer itself, which is the newest layer in flight. ``DWCONV`` A (56x56 outputs, 32 channels, PERF, 112 tiles) is followed without ``WAIT`` by a ``CONV`` B with ``MIN_MODE`` TRIPLE. A issues its last tile, B asks for TRIPLE, QUIESCE cancels A's two queued tiles, and REGROUP restarts A from its first tile in TRIPLE, 896 tiles of 16 pixels by 8 channels or about 29,000 cycles. Without ``LAYER_REPLAY`` only the two cancelled tiles are computed again. Neither document gives the outcome.
     - low
     - The interface's "Mode changes" section states the outcome and the tiles issued. The mode state machine notes a rise for the layers in flight from the entry of the sequence to the end of DRAIN, and REGROUP restarts the issuing layer only where one was noted. A sequence entered only for a waiting start restarts nothing, so the cancelled tiles are issued again in the new mode and the start is taken as without ``LAYER_REPLAY``.
     - ``unit/cmd`` (a waiting start whose older layer's last issue is taken back in QUIESCE, with and without a rise of ``MODE_FLOOR``) and ``top/overlap_dw_layer_replay`` (``LAYER_REPLAY`` set: ``DWCONV`` then ``CONV`` with ``MIN_MODE`` TRIPLE, an alert inside a ``DWCONV`` layer, and an alert in the first cycles after a ``CONV`` to ``DWCONV`` boundary)
   * - R30
     - A depthwise cancel drops the write records of the tiles it takes back, youngest first. Were a tile of a newer ``CONV`` layer taken after the cancelled ``DWCONV`` tiles, its record would be the youngest and would be dropped in their place. Once the depthwise layer is written, a third layer checked against the convolution could read that tile's outputs before they are written. ``DWCONV`` A has its last two tiles queued, ``CONV`` B starts, the feeder takes B's first tile, the alert rises and QUIESCE cancels A's two tiles.
     - none
     - None needed, because the case cannot happen. The tile sequencer behind a depthwise layer may issue only "once the checker's input select has left the depthwise engine", and the select leaves only after the depthwise layer's last tile has entered the checker and the engine has reported its drain lanes empty. A cancel takes back only tiles that have not started to stream, so while one exists B has taken no tile and holds no record. Between two ``DWCONV`` layers the engine issues the newer layer's tiles behind the older one's, and a cancel takes both back. The fix of R27 shortens the gap but keeps this rule.
     - ``top/mode_alert_boundary`` (``DWCONV`` to ``CONV``, alert one cycle after B starts with A's last tiles queued) and ``top/overlap_mode_rise`` (``DWCONV`` to ``CONV`` in TRIPLE) run the cancel with the convolution started or waiting and compare both layers with the model
   * - R31
     - The safety unit's active register drives the array's test preload and steers every chain lane, and the array's clear reaches every PE. A TRIPLE job runs and one upset sets the active register, so every copy of the tiles in flight takes the same preload (or the self-test's lanes) and the vote passes a wrong value. A spurious clear in mid-tile drops the operands of every copy alike, which neither the compare nor the vote can see.
     - high
     - The preload, the lane steering, the checker's routing and the clear act only while two reset registers agree: the safety unit's pass-active register and the command processor's grant of the array, each a ``chw_keep_reg``, each formed again every cycle from the pass state or the request. The command processor grants the array only with no job running and takes no job while it is granted. The agreement is registered beside its loads, in one select register per chain lane and one test and clear register pair per array column and row parity, so an upset of such a register reaches one copy only. ``chw_top`` asserts that no job tile is fed, accumulated or drained while either register is set. The drain checker's side follows a majority of the two and a register of its own, so an upset of either in a pass sends nothing to the job path, and a running pass that finds either low is abandoned and runs again.
     - ``top/selftest_ctl_flip`` flips pass-active, grant and the clear source one at a time in DUAL, TRIPLE and PERF jobs, with no wrong byte, clean jobs and clean passes after them. ``top/selftest_clear_step`` upsets pass-active and the grant for one cycle in the middle of a pass, which must send nothing to the job path, abandon the pass without a failure and run it again clean. ``unit/safety`` sets each of the three alone for one cycle during a job and finds no lane steered, no preload or clear register set and no checker clear, and abandons a pass that loses its grant or its pass-active register for one cycle, which then runs again. ``unit/array`` runs the preload and a clear in mid-traffic with only one of the two set and finds both without effect.
   * - R32
     - A PE's test input stuck at 1 would preload every tile of every job in every copy alike. The clear that an abandon relies on never runs within a pass, so most faults on the clear and reset of the operand flags are not detected by ``make stuck_at``.
     - medium
     - Sub-pass 0 runs with the preload off, so a stuck test input changes its signature, and the preload stays off in the clear tile. A clear step after sub-pass 0 feeds an untagged clear tile and clears the array and the drain checker with its operands, products and results in flight, 40 cycles after its first slot.
     - ``unit/safety`` (clear timing and what is in flight at the clear, a clear stuck at 0 in every PE or in column 0 fails the pass, a test input of one PE stuck at 1 fails sub-pass 0), ``unit/array`` (a clear in the middle of tiles), ``top/selftest_clear_step`` and ``make stuck_at`` (the remaining clear and reset faults by cause, under "Stuck-at coverage of the self-test" in ``doc/testplan.rst``)
   * - R33
     - CI on a machine with two cores. ``.ci/run`` ran ``make test`` over every test of ``dv/tests.list`` and ``make coverage`` over every test in 39 Verilator builds. On eight cores ``make test`` alone used about 25,000 s of processor time, while two cores give 4,800 s in 40 minutes, so the run stopped at the 120-minute limit.
     - high
     - ``make test`` runs the fast list of ``dv/tests_fast.txt`` and ``make regress`` the whole list. ``make coverage`` runs the subset of ``dv/coverage/tests.txt`` on the two top-level Verilator builds and two unit builds, one build at a time. The simulator compiles each testbench build once before the other tests of that build start. ``.ci/run`` prints the wall and processor time of every stage and stops a stage at a time-out of its own.
     - The two-core run of ``.ci/run`` (``taskset -c 0,1``) against 40 minutes. It misses that time, which ``doc/known_issues.rst`` lists as a missed target.

Spare-column repair
-------------------

The spare column pair and the repair flow were reviewed twice. R34 to R38 came from a reviewer who had the requirements and the architecture, before any of their RTL was written. R39 to R50 came from a second reviewer who also had the interface specification of the repair, while the RTL was being written, and who worked each case on paper from the documents alone. Their fixes changed the specification after the first RTL was written.

.. list-table::
   :header-rows: 1
   :widths: 4 30 6 30 30

   * - Id
     - Failing case
     - Severity
     - Fix
     - Cover
   * - R34
     - A candidate map that skips pair 5 is pending while TRIPLE jobs run. One upset in the apply logic loads it into every map copy in the middle of a tile, so all three copies of output (r, 5) move to pair 6 with mixed partial sums, agree, and the vote passes a wrong value.
     - high
     - The copies load only while two registers agree, the safety unit's apply state and the command processor's grant of an idle array, each registered again per class beside the copies. The pending and committed maps carry parity. An assertion checks that the copies change only with the array empty, and the formal copies proof leaves the load path free.
     - ``top/repair_map_flip`` and ``top/repair_map_flip_short`` (apply, grant and load registers flipped in PERF, DUAL and TRIPLE jobs with a change pending), the ``copies`` proof of ``make formal`` at 4 x 6 with the load inputs unconstrained
   * - R35
     - A stuck accumulator in the unused spare fails every trial part, so every pass is reported uncorrectable and the floor stays TRIPLE on a good array. An activation fault in pair 3 under a trial map that skips pair 9 also fails the trial part, and repair would be refused.
     - high
     - The trial part is judged apart. A failure there alone marks the spare path unhealthy as a corrected event and leaves the floor, and repair uses the lowest failing pair of the regular part. The confirm pass judges the spare.
     - ``top/repair_spare`` (faulty spare alone), ``top/repair_trial_rotate`` and ``top/repair_trial_rotate_n8`` (activation fault at pair 3 over rotating trial maps)
   * - R36
     - A stuck-at appears during PERF job A, whose outputs are written wrong. The next pass fails and the repair confirms with only a corrected event, so nothing tells software that A's results are suspect.
     - high
     - A failing pass is always reported as uncorrectable, and its fault record keeps the id of the last job completed before it. The repair adds its own corrected event.
     - ``top/repair_perf_job``
   * - R37
     - A PERF tile runs under "skip 5" and copy (0, 0) reads "skip 4" for one cycle. Pair 4's even columns take zero weights and a stale operand walks right, about 190 outputs are wrong, and they are written after a corrected count.
     - medium
     - A copy that differs from the other three marks every tile in the chain lanes, the array and the drain checker as mismatched in every mode, as a parity error does, so those tiles replay.
     - ``top/repair_map_flip`` (each map copy flipped in PERF, DUAL and TRIPLE jobs)
   * - R38
     - A payload keeps the job queue full. A repairable failure raises the floor, and queued jobs abandon every confirm pass, so the block runs in TRIPLE for good. After reset, software writes the map and queues jobs, which run in PERF on the faulty pair before the confirm.
     - medium
     - A pending change raises the rate level to TRIPLE and is scheduled like a requested pass, which holds queued jobs while the alert level is low. Only an alert rise abandons it.
     - ``top/repair_stream`` and ``top/repair_stream_short`` (continuous job stream with a repairable fault), ``top/repair_write_job`` (a software write during a job and after reset with jobs queued)
   * - R39
     - A map copy flips while a PERF tile drains, with K = 32. The copy steers the drain lanes of row 6 from their neighbour pair for one cycle, and 13 wrong outputs are written, because a PERF tile is judged before its results leave and cannot be held back. Only a corrected event is reported.
     - high
     - A correction while a judged PERF tile still has results in the array or the drain lanes is reported as a map error, which aborts the job, instead of a corrected event.
     - ``top/repair_map_flip`` (PERF jobs)
   * - R40
     - A pass is abandoned in its trial part, or a confirm pass loses its grant to an upset, and the array is handed back under the trial or candidate map, which was never confirmed. A later PERF job runs on it.
     - high
     - Every pass ends by loading the committed map. Where the grant was lost, the safety unit asks for the array again before any job and loads the committed map in a short restore step. The committed map is held with parity.
     - ``top/repair_alert_confirm`` (alert during a confirm pass), ``top/repair_map_flip`` (grant flipped with a change pending)
   * - R41
     - A fault in pair 3 shows only in the trial part under a trial map that skips pair 9. Pairs below 9 route as without a map, so the spare cannot cause it, yet the spare is marked unhealthy, the floor stays at PERF and the good spare is lost.
     - high
     - A trial-only failure marks the spare path only where its lowest failing pair lies above the skipped pair. Below it, the pass fails and is diagnosed as a regular one.
     - ``top/repair_trial_rotate``
   * - R42
     - A transient upset of an accumulator, a map copy or the apply register during a pass fails a healthy pair. With automatic repair on, the confirm pass passes and the spare is spent, so a later permanent fault cannot be repaired.
     - medium
     - A map copy correction abandons a running pass. A retest before an automatic change is not built, so a transient in a PE register can still spend the spare, which the specification states as a limit.
     - ``top/repair_map_flip`` (copy flips during passes)
   * - R43
     - The specification abandoned a pass "when a job is queued" with the alert level high, which reads as a push. A job queued before the pass's start cycle would then never abandon it.
     - medium
     - The specification states the level: the queue holds a job while the alert level is high. The design already used the level.
     - ``top/selftest_abandon`` and ``top/repair_alert_confirm``
   * - R44
     - Two rules of the specification said when an abandoned confirm pass runs again, one after the alert falls and one at an idle cycle during the alert.
     - medium
     - It runs again after the alert level has fallen, as any abandoned pass does.
     - ``top/repair_alert_confirm``
   * - R45
     - With the fault queue full, the record of a failed pass is dropped, and the id of the last job before it and the diagnosed pair are lost.
     - medium
     - ``REPAIR_LAST_FAIL`` keeps both fields of the last failed pass.
     - ``unit/ctrl``
   * - R46
     - A pass fails by time-out or a stray result, with no failing pair. Automatic repair would skip pair 0 and the cause would never be found.
     - medium
     - No automatic change is made for a failure without a diagnosed pair.
     - ``unit/safety``
   * - R47
     - A map write in the start or last cycle of a confirm pass, a ``CLEAR`` meeting a status event, and a ``MODE_FLOOR`` write meeting a commit had no defined outcome.
     - low
     - A map write is refused from the start cycle to the last cycle of a confirm pass, an event wins over ``CLEAR``, and a ``MODE_FLOOR`` write in the commit cycle is kept.
     - ``unit/ctrl`` and ``unit/safety``
   * - R48
     - The pending hold was missing from the mode rules, so a map write during a layer with ``LAYER_REPLAY`` set could restart the layer, re-tile it or leave it in PERF.
     - low
     - The hold is part of the rate level, and follows its rules for rises, falls and ``LAYER_REPLAY``.
     - ``top/repair_write_job``
   * - R49
     - A software map that skips pair N/2 computes as no map but would show as a map in use, which would stop trial parts and automatic repair.
     - low
     - A map write that skips pair N/2 is taken as no map.
     - ``unit/ctrl``
   * - R50
     - Two map copies flip in one cycle. A 2-2 split had no defined majority, the abort could be read as lasting, and the map to load again had no protected source.
     - low
     - A copy without a three-way majority keeps its value. The map error aborts the running job, no job starts until a restore step has loaded the committed map, and the committed map is held with parity.
     - ``top/repair_map_flip``
