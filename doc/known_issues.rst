Known issues
============

This list holds every failing test, missed target, part not built and known weakness of the block, each with its reason.

The entry of a failing test begins with ``test NAME`` in double back quotes, then the words "may fail" and a second span in double back quotes that lists what may fail in it: the labels of the assertions that may fire, and the word ``checks`` where the testbench's own checks may fail. ``make test`` and ``make regress`` report a listed test as KNOWN, and do not fail on it, only where every assertion that fired is named in its entry, its checks failed only where the entry says ``checks``, and the testbench reached its summary line with no watchdog, time-out, crash or other error. Any other failure fails the run, of a listed test or not, and so does an entry that does not say what may fail. The simulator prints each error with its scope, and an assertion is named by the last part of that scope, its label. A failed check is an error of the testbench's ``check`` routine.

The top-level testbench prints only its first 40 failed checks, but it always prints its watchdog, which no entry can allow.

``make coverage`` reads the ``test NAME`` entries and the entries that begin with ``coverage test NAME`` (a test that fails in its Verilator run alone), both in the form above, and judges its Verilator runs by them in the same way. It also reads the entries that begin with ``coverage lines BUILD`` or ``coverage branches BUILD`` (a figure under 90%, where BUILD is ``default``, ``reduced`` or ``both``) and ``cover c_NAME`` (a cover point that no test hits). It prints each listed miss as a KNOWN MISS and fails on any miss that is not listed. A listed miss is still a missed target, never a pass.

Failing tests
-------------

* ``test top/repair_map_flip`` may fail ``a_tile_after_clear_first a_map_change_empty``. It passes every check of its own (no wrong byte, the replays, ``CNT_MAP_CORR`` and the error outputs as specified), but two design assertions fire in it: ``a_tile_after_clear_first`` (an operand of a cleared tile reached a PE after the clear) and ``a_map_change_empty`` (the map in use changed with a tile in the array). Both follow the upsets that the test plants in the map copies, their load registers, the apply register and the grant, and their cause has not been traced.
* ``test top/repair_map_flip_short`` may fail ``a_tile_after_clear_first a_map_change_empty``. It fails in the same way as ``top/repair_map_flip``, on fewer upsets.
* ``test top/repair_pe_n8`` may fail ``checks``. It runs the self-test at N = 8, for which the interface specification defines no patterns or expected values. The design's expected values are those of N = 32, so every pair fails in every pass, with or without a fault, and no repair is confirmed.
* ``test top/repair_pe_n4`` may fail ``checks``. It fails for the same reason at N = 4.
* ``test top/repair_trial_rotate_n8`` may fail ``checks``. It fails for the same reason at N = 8.
* ``test top/range_tail_xfer`` may fail ``checks``. Where a transfer run has several words at or above 0xC0000 and starts beyond 0xC0000, ``CPL_ADDR`` names a later word than the first in transfer order (0xC0088 for a ``LOAD`` of 16 bytes to 0xC0080, 0xC0110 for a ``STORE`` of 32 bytes from 0xC0100), in 5 of its 13 cases. Status, index, the absence of later bursts and memory are as the model gives. The specification names "the first word found out of range" and does not say in which order the words of a run reach their banks, and the test takes transfer order. A single word beyond and every run that straddles 0xC0000 report the expected address.
* ``test min/range_tail_xfer`` may fail ``checks``. It fails in the same way on the reduced build.

* ``coverage test unit/drain_floor_n4`` may fail ``checks``. It fails in Verilator with 1 of 29,423 checks and passes in the simulator. Verilator draws other random tiles from the same seed, and one verdict fell within 4 cycles of the floor change that decides it, a window that the test requires to stay empty because the specification does not fix the cycle in which the checker compares an epoch with its floor. No check of a verdict failed.

Missed targets
--------------

* ``make pnr`` fails on two of its builds, the hierarchical builds of the scratchpad and the depthwise engine below. Every other build routes every net with no router DRC violation, has no negative slack at either corner and is proved equal to its RTL, and so does every block of these two builds.
* The hierarchical build of the scratchpad (``chw_spad+...`` in ``doc/layout.rst``) misses setup at WC, so ``make pnr`` fails on it. With its banks in two rows along a central channel and setup repair aiming 120 ps past zero, it routes every net with no router violation, meets hold at both corners and setup at BC (+365.5 ps), and its own logic is proved equal to its RTL with its 17 blocks at their pins, but setup misses at WC by 34.3 ps. The worst path runs from the valid register of a read lane's buffer through a bank's arbiter and the crossbar select to the bank block's request input, and a path from the same registers to ``o_pwr_grant`` misses by 14.6 ps. These paths cross the channel between the lane buffers and the banks within one cycle, and the unit cannot buffer a wire over a bank block, which is routed on M1 to M5. A register stage in the crossbar would add a cycle of read latency, which ``doc/interface.rst`` does not allow. Placing each lane's buffer next to the banks it uses most, or splitting the select within the cycle, was not tried. Every block of the build meets every criterion.
* The hierarchical build of the depthwise engine (``chw_dw+...``) has no routed layout, so ``make pnr`` fails on it. All 34 of its blocks meet every criterion. With the lanes placed round the line buffer, each facing the pins of its read bytes (``syn/dw_place.tcl``), and the fetch block in a corner of that ring, global routing gives up with 793 tracks of overflow left, after design repair has added about 62,000 buffers to the wires from the fetch's weight outputs and the lanes' tap outputs, which cross the blocks. The worst setup slack at WC after the clock tree is -1,058.1 ps, from the fetch block to a lane block. With the blocks placed by the macro placer, on commit f0b9181, the unit routed but missed setup at WC by 1,416.4 ps after repair and hold at WC by 417.1 ps, and that run was stopped in detailed routing. A larger die, the macro placer with the line buffer's present pin places, and moving the weight select and the drain lane logic into the lane blocks were not tried.
* CI (``.ci/run``) aims at half an hour, and on two cores of the 8-core build machine (``taskset -c 0,1``) it is held to 40 minutes, so that a CI machine 2.7 times slower stays within the 120 minutes of ``.ci/run``. The release run took 60 min 41 s with ``make regress``, the gate-level run and layout on the other six cores (``make test`` 25 min 29 s, ``make coverage`` 24 min 38 s, ``make mutants`` 9 min 1 s), and the fastest run took 49 min 56 s on a quieter machine with nine fewer tests in the fast list. Most of the time goes to the four Verilator builds of ``make coverage`` and to the simulator's compile of each top-level test, because the simulator shares no compile between tests. Its batch mode runs each test at the cost of a run of its own, and its cache saves about 4 s of a top-level test's 30 to 40 s of processor time. The stage time-outs of ``.ci/run`` give ``make test`` and ``make coverage`` only about 2.2 times their time in the run that set them, because the 120 minutes cannot hold more. On commit ca47cae, with 126 tests in the fast list, ``.ci/run`` took 47 min 3 s on all eight cores and 12,670 s of processor time, about 106 minutes on two cores, which was not measured under ``taskset``. On commit 93f75ba, with 129, it took 64 min 15 s and 20,030 s of processor time on a machine that layout and synthesis runs shared.

Not built
---------

* The closure of spare-column repair. ``make stuck_at`` gives no figure for the repair multiplexers and the map copies, and its PE and voter figures come from a capture of an array without the spare pair. The whole ``make fault_campaign`` has not run on the repair RTL, only the campaign's map shards.
* A layout of the whole top level (``chw_top``) with every net routed, no router DRC violation and timing met, and a proof that its routed netlist equals its RTL. The layout is signed off unit by unit instead (see "Timing and layout"). The last top-level runs at N = 4 ran out of memory in the clock tree step or were left with router violations, and the equivalence checker gave no answer on the synthesized top level at N = 4 within 37 minutes and 9.1 GB.
* The depthwise engine at array sizes other than N = 32, because its fetch serves 32 lanes over four scratchpad lanes. ``chw_dw_fetch`` stops elaboration in any other build that sets ``ENABLE_DEPTHWISE``, so the top-level tests at N = 4 and N = 8 and the gate-level tests of ``make gls`` run without the engine and check nothing of it.
* Completion status 5 (``SELFTEST``), which the interface specification reserves and this release never produces. Jobs continue after a failed pass in the raised floor mode, so the cover point ``c_abort_selftest`` is excluded in ``dv/coverage/exclusions``.

Surviving and waived mutants
----------------------------

``make mutants`` reports a mutant listed as ``survivor N`` as a known survivor and does not fail on it. It reports a mutant listed as ``mutant N`` as waived once the equivalence proof ``dv/mutants/mN.eqy`` passes, and at most two mutants may be waived.

* ``survivor 48``: the first loop over the two layer contexts in ``chw_cmd_mode`` runs one pass past the last context. The extra pass reads ``i_ctx_busy[2]`` past the end of the vector, which a simulator reads as unknown, as 0 or as index 0, and under each reading the flight mode and the layer level are unchanged in every cycle, so no test can kill it. ``dv/mutants/m48.eqy`` proves it equal to the design, but ``make mutants`` does not run that proof because both waivers are taken.
* ``mutant 32``: the mutated loop over the banks of the scrub engine runs one step past the last bank, where every read and write falls outside its array and is dropped, so the logic does not change. ``dv/mutants/m32.eqy`` proves the mutant equal to the design.
* ``mutant 36``: the mutated loop over the channel groups of the depthwise sequencer runs one pass past the last group, which indexes a fifth group that does not exist, so its read finds no block and its write is dropped. ``dv/mutants/m36.eqy`` proves the mutant equal to the design.
* ``survivor 71``: the mutated loop over the column pairs of ``chw_safety_diag`` runs one step past the last pair, where the write falls outside the pair registers and is dropped, so the pair signatures do not change. ``dv/mutants/m71.ys`` proves it equal to the design with the equivalence passes of Yosys, since its eqy job ``dv/mutants/m71.eqy`` gave no answer after ten minutes, but ``make mutants`` does not run that proof because both waivers are taken.
* ``survivor 92``: the mutated loop over the range-check history of ``chw_spad`` that clears it at reset runs one step past its last stage, where the write falls outside the array and is dropped, so no output changes. ``dv/mutants/m92.ys`` proves it equal to the design with the equivalence passes of Yosys, with the banks, arbiters, init, scrub and encoders as black boxes, but ``make mutants`` does not run that proof because both waivers are taken.
* ``survivor 93``: the same holds for the loop that shifts the range-check history, which ``dv/mutants/m93.ys`` proves equal to the design.
* Mutants 1, 29, 38 and 69 no longer apply, because their lines are gone, and ``make mutants`` reports them as gone. The job fields of a failed pass now go into the report register when the pass starts, so the register whose reset mutant 69 changed is gone. The line of mutant 1 moved into the skid buffer that both DMA address channels share, from which mutant 34 is drawn against the same test.

Weaknesses
----------

Redundancy domain
~~~~~~~~~~~~~~~~~

* The drain checker's own control state (slot table, pointers, attempt counter) is outside the redundancy domain, and so are address generation, sequencing and post-processing.
* The depthwise engine checks no byte parity after the fork into lane copies, and its tags never carry ``parity_error``. Its fetch unit, line buffer addresses, weight staging register, sequencer and the stream's step, tile and column registers are shared between copies, so an upset there spoils every copy alike and is not detected.
* The feeder's route logic between its mode register and the chain lane registers is shared by both chain lanes of a row or column, and so by every copy of the outputs they feed (synthesis shares 763 cells of it). A fault in that logic, as distinct from an upset of the register, can give every copy the same wrong operand, which neither the compare nor the vote can see, and no test plants one.
* ``syn/check_copies.py`` checks that the registers of redundant copies stay apart in the netlist, not the logic in front of them. Synthesis cuts its search for shared input logic short at the depthwise control copies and at about 2,550 depthwise lane registers, and a trace of one synthesized netlist, outside any make target, found cells that feed copies of one output. They read only the shared weight staging register and the reset, abort, flush and layer control inputs, and about half of the cells in front of each step control copy feed two copies or more, so a transient upset in such a cell reaches every copy alike. The PE hops and chain lanes were not traced.
* An upset of a register that holds the self-test's agreement of pass-active and grant (one select register per chain lane, one test and clear register pair per array column and row parity) during a job reaches one copy of the outputs. The compare and the vote see it in DUAL and TRIPLE, but it corrupts a PERF job unseen, as an upset of any array register does.
* The safety unit forms its alert level in a counter of its own, by the same rule as the command processor, and the two copies are not compared.

Drain checker and replay
~~~~~~~~~~~~~~~~~~~~~~~~

* A tile committed with a pixel count of zero would stop the drain checker's readout at its slot, because the read pointer moves on only when a read ends or a dropped slot is skipped. The tile sequencer and the self-test never hand over such a tile (``chw_tileseq`` asserts it), so only the harness of the ``slice`` proofs reaches that branch.
* The drain checker tracks the failed attempts of one tile position at a time. A failure outside that position, before all of it has retired, restarts the count, so a later failure there counts from one again.
* An upset in a skew register while the lanes hold bubbles can raise a parity error on a bubble, which costs a replay that is not needed. No output is wrong.
* ``CNT_MISMATCH`` counts the outputs of the first mismatching row of each tile, as the fault record reports them, not every mismatching output. A column of corrupted outputs counts as one.
* The completion record of a ``MISMATCH`` abort has a failing address of zero. The fault records give the tile.
* With ``CTRL.LAYER_REPLAY`` set, every mode rise restarts the newest layer, escalations included, even where the escalation came from a tile of the older layer.

Spare column pair
~~~~~~~~~~~~~~~~~

* The tile marking of ``unit/drain_array_map`` stands in for the feeder by marking every tag it has not yet sent.
* The map marking of the feeder (``i_map_corrected``) is tied low in its unit testbench and has no test of its own below the top level.
* ``make stuck_at`` gives no figure for the repair multiplexers and the map copies. The multiplexers sit in ``chw_array`` between the PEs, and neither a netlist of that logic alone nor a capture of the array's inputs over the passes of a trial map rotation has been written, so the target measures the PE and voter netlists only.

Control interface
~~~~~~~~~~~~~~~~~

* The AXI4-Lite ready and valid outputs, ``o_irq`` and the error pulses are gated with ``i_rst_n`` through one gate, so that they are low from the first cycle of a reset. This makes a path from the reset input to these outputs that needs its own timing budget, apart from the reset tree of the flip-flops.

Layer overlap
~~~~~~~~~~~~~

* A depthwise tile behind a ``CONV`` layer is issued in TRIPLE within the alert budget, but it streams only once the drain checker's input has moved to the depthwise engine, after the convolution's last tiles have left the array. Behind a convolution with a reduction of 576, the first TRIPLE depthwise tile reached the drain checker up to 699 cycles after the alert (``make regress``, ``top/overlap_conv_dw``).
* A depthwise tile's read span covers the columns of a full run of its mode, whatever its pixel count, so a short tile at the end of a row can wait for bytes of the next row that it does not read.
* Behind a ``DWCONV`` layer the tile sequencer hands the feeder no tile until the drain checker's input has left the depthwise engine, so the feeder fetches the next layer's first operands only after the depthwise tiles have streamed.
* A layer with a residual input waits until the older layer has been written, because the residual address is read from the parameter table and is not known to layer control.
* A layer whose padded row bases wrap below scratchpad address zero (an input within its top and left padding offsets of address 0) reads the whole address space in the read-after-write check, so it always waits for the older layer.
* A tile's read span ends at its highest row base plus the kernel extent, so the bottom and right padding of a layer's last tiles can reach past its input tensor. Such a tile can wait for writes of the older layer that lie just above the input, although it reads none of them.
* A change of the drain checker's input from the array to the depthwise engine waits until the feeder has been empty for 2N + 8 cycles (72 at full size). This is a margin taken from the drain timing, not a proven bound, and assertions in ``chw_top`` fail the run if a result comes from the engine that the input does not select.
* The feeder accepts a tile only while both contexts hold their constants, so a tile of the older layer offered within about 20 cycles of a newer layer's start waits for the newer layer's constants.
* The feeder gates every operand with ``i_release``, not only a layer's first one. The input select never switches while an engine holds a tile, so this costs no cycle, but no assertion checks that at the top level.
* A layer that starts while another is in flight never takes a lower tile mode than the one in use. In a chain of layers that all overlap, a fall of the alert, floor or policy level is therefore taken only by the first layer that starts with nothing in flight, a layer with ``WAIT`` or the next job.
* Where a layer that asks for a higher tile mode waits to start behind a ``DWCONV`` layer, the depthwise engine cancels that layer's queued last tiles in QUIESCE, and they are computed again in the higher mode. In TRIPLE two PERF tiles of 32 pixels by 32 channels become up to 16 tiles of 16 pixels by 8 channels.
* An engine whose issue-done level fell later than the second cycle after a start or restart pulse would let a third layer start too early. The compute side's contract fixes this timing, but no assertion in the command processor can check it.
* The completion record of a job aborted by an out-of-range access during a compute layer names the oldest layer in flight, which need not be the layer whose access failed, because the scratchpad's range event carries no context.
* Descriptors read ahead during a self-test pass fill at most the four descriptor slots and the decoded head, so a job whose first layer is its sixth descriptor or later still waits for a bus read.
* Post-processing holds the pixels of one layer context at a time, so at each change of context, and at the first tile of a restarted layer, it empties its 19-stage pipeline and repeats its setup. The cost per layer has not been measured at the top level, and meanwhile the drain checker holds the next layer's tiles.
* The pooled pending address of post-processing is conservative, so a chained layer can wait on pooled rows that are already written.

Mode changes
~~~~~~~~~~~~

* After an escalation, DRAIN also waits for the tiles of the old epoch that the feeder still holds, although the drain checker drops them. This lengthens the recovery by up to the rest of one tile and one further tile.
* The sequencer re-tiles only when it sees the new mode in REGROUP, so the first tile of the new mode is offered N/2 + 2 cycles (TRIPLE) or N + 2 cycles (DUAL) after the hold falls. The alert budget includes this time.
* The bound that the command processor asserts for DRAIN, 8 x max(K, 32) + 2,048 cycles, is a generous limit that leaves room for feed bubbles, not a proven worst case. It uses the K of the newest layer, although DRAIN can wait for a tile of the older one.
* In a ``DWCONV`` layer the tiles that the depthwise engine cancels on a mode rise are fetched again, so the first tile in the new mode starts to stream only after a fetch of all three input rows. The alert bound counts tile issue, which comes before that fetch.
* Where a job aborts in DRAIN, the command processor pulses ``o_layer_abort`` in the first RUN cycle after it, one cycle later than the state table of the specification suggests. The job ends with the right status.
* ``o_eff_mode`` and ``STATUS.EFF_MODE`` follow a rise one cycle after the state machine has seen it. The specification does not fix this timing.

Safety unit and scrub
~~~~~~~~~~~~~~~~~~~~~

* The self-test bypasses the feeders and their skew lines, the tile sequencer and post-processing. It covers the PE array and the drain checker's compare, vote, hold buffer and verdict logic only.
* In a fault-free pass every tile of sub-passes 2 and 5 mismatches in its first row, so their signatures hold only fault words. The compare and the vote of the rows after row 0 are therefore never seen to find a mismatch in a pass.
* A result or operand flag that survives the clear step in one PE reaches one drain lane only, and the drain checker starts a tile only where two of its three tile-finding lanes are live, so the signatures do not show it. ``unit/safety`` holds the clear of PE (2, 0) alone at 0 through a pass, and the pass passes. A clear that misses every PE or a whole column fails the pass.
* With the alert level low, a self-test pass can be requested while a job is queued but not yet taken, and it then runs first. With ``SELFTEST_CTRL.PERIODIC`` set and a ``SELFTEST_INTERVAL`` shorter than a job, a pass runs between every two jobs outside an alert, so passes can take most of the array's time.
* The self-test hold slot drives ``first`` and ``last`` with ``valid`` low on the chain lanes. The PE ignores the flags of an operand without ``valid``, but no other unit may read these lanes during a pass.
* The fault-rate level counts fault records, including the records of parity errors, and a write to ``FAULT_WINDOW`` or ``FAULT_THRESHOLD`` discards the count of the current window.
* A third bit flip in a poisoned scratchpad word can make it read as a correctable word (16 of the 72 possible flips), which is beyond what SECDED covers.

Scratchpad, DMA and memories
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* The bank mapping spreads some pixel pitches badly. At pitches of 120, 136 and 240 words, 32 pixel bases give 7.39, 7.58 and 6.97 words per cycle on the 16 feeder lanes (``make test``, ``unit/spad``), below the 8 that both feeders need on average, so layers with these pitches run with feed bubbles.
* The Liberty and LEF files of the register-file macros do not say what the read port gives between reads or when a word is read in the cycle it is written. The simulation models in ``dv/models/`` hold the last word read and return unknown bits for the written bits of such a word, and the RAM wrapper asserts that the design never reads a word in the cycle it writes it.
* The depthwise line buffer holds four input rows rather than two, so that the fetch of the next output row can overlap the last tile of the previous one. This costs 256 Kbit in 16 one-port RAMs.
* Both line buffers use 64 of the 256 words of each ``fakeram7_256x32`` macro, because every bank holds a quarter of the 256 columns. The 64-word ``fakeram7`` macros have their pins 0.048 to 0.192 um apart, against 0.528 um on ``fakeram7_256x32``, and would take 7 to 13 macros per RAM. The two buffers take 192 macros for 384 Kbit of storage, and the macros of the depthwise buffer alone cover 44,030 um2.
* The wait registers of the line buffers' RAMs add 4,208 flip-flops to the depthwise buffer and 2,160 to the pooling buffer. The depthwise write path itself shrank from 2,055 flip-flops of mask, data and address to 265.
* That no write of a line buffer finds its RAM read while another write waits rests on the access patterns that "Memories" and "Line buffer and fetch" in the microarchitecture give for each buffer, not on a stall. A pattern outside them, such as consecutive pooled pixels that fall in one bank twice in a row, would lose a write. ``chw_ram_bank`` asserts the rule in every simulation (``a_write_room``), and no test has fired it, but no formal proof covers it.
* The command processor ends a written layer 4 cycles after post-processing reports it done, because the done comes at least two cycles after the grant of the layer's last write and the range check reports six cycles after a grant. ``a_layer_end_checked`` in ``chw_cmd`` checks that no post-processing write has its range check pending when a layer ends, but only where no other layer is in flight, because the scratchpad's pending flags do not tell the writes of two layers apart.
* DMA strides are unsigned, so a transfer cannot step backwards through memory, and descriptor fetches take priority over transfer bursts on the read address channel.
* Where several words of one output pixel lie at or above 0xC0000, the failing address of the ``RANGE_ERROR`` abort is the word whose write reached its bank first, which need not be the lowest, because the interface specification does not fix the order in which post-processing writes the words of a pixel. A pixel of 12 INT8 channels wholly beyond the end reported 0xC0008. The same holds for a transfer run with several words beyond (see ``top/range_tail_xfer``).
* Where two client reads find poisoned words within the few cycles before a compute layer's poison report reaches the command processor, the failing address of the ``POISON`` abort (``CPL_ADDR_LO`` and ``CPL_ADDR_HI``) names the later word, not necessarily the one that the aborting read found.

Throughput
~~~~~~~~~~

* The depthwise engine starts each output row with a tile of 33 cycles and ends it with one of 32 cycles whatever its pixel count, and at stride 2 it is limited by the fetch of two new input rows per output row. On a resident 56x56 layer it reaches 83.7% of its peak (``make test``, ``unit/dw``).

Timing and layout
~~~~~~~~~~~~~~~~~

* The layout is signed off unit by unit. The wiring between the units and the logic of ``chw_top`` itself (one register and the selects between the self-test and the job path) are laid out in no build. The logic of ``chw_dma``, ``chw_spad``, ``chw_dw`` and ``chw_post`` outside their sub-units (run FIFOs, lane buffers, bank selects, crossbar, lane fan-out) is laid out in the hierarchical builds of ``doc/layout.rst``, of which the DMA's and post-processing's meet every criterion. The logic of ``chw_spad`` and ``chw_dw`` outside their sub-units therefore has no signed-off layout (see "Missed targets").
* The PE array, the feeders and the drain checker are laid out at N = 4 only, apart from the drain checker's hold buffer, which is laid out at full size (``chw_drain_hold``). The full-size design is timed only before placement, by a synthesis report that takes the clock as ideal and each wire by its fan-out.
* In a hierarchical build each hardened block is timed at its pins by the model of its own layout, and the proof of the unit compares the blocks at their pins only. The inside of a block is proved by the block's own build. Each block is routed on M1 to M5 only, so that the unit can pass over it, which the flat sub-unit builds do not restrict.
* The port budgets of ``syn/chw_top.sdc`` (500 ps at each side) are set for each unit and sub-unit alone and are not derived from the neighbour across the port. Two sub-units that each use their own budget can together exceed the clock period, which only a build that holds both shows. In the hierarchical build of post-processing the path from ``o_res_bytes`` of the residual reader to the residual byte input of a lane missed setup at WC by 361.9 ps, although each of the two sub-units met its budgets alone, until the reader gave those bytes from registers. The input ``i_abort`` of the same build reaches the reader block through the unit's hold buffers, and the build's worst setup slack at WC is +28.3 ps, because the reader's own path from that pin takes about 640 ps of the period.
* A hardened block is laid out again only when its synthesized netlist or a file under ``syn/`` is newer than its abstract, so a change of a setting that applies to other builds only lays out every block again.
* Synthesis builds the same RTL differently from run to run, and the margin of one cone in post-processing has moved by more than 230 ps between two ``make synth`` runs, so the margin of one run is not a bound.
* Every unit is laid out with the same port budgets (500 ps and 50 ps), which are not derived from its neighbours. Synthesized alone under them, the feeder keeps about 40 paths between registers under 167 ps (+84 to +164 ps) and the depthwise engine one endpoint (a span extent register of the sequencer, +166.3 ps), though none of these is under 167 ps in the whole design (``make synth SYNTH_TOP=UNIT`` and ``make synth``). Since ``make synth`` fails on any endpoint under 167 ps, ``make synth SYNTH_TOP=chw_feed`` would fail on those paths. It has not run since that check was added.
* The port clocks of ``syn/chw_top.sdc`` take the midpoint of each unit's own clock tree as the latency that the SoC delivers, and outputs take the fast-corner latency for both checks. Output setup at WC is therefore pessimistic by the gap between the corners (46 ps in ``chw_ctrl``, 63 ps in the feeders at N = 4).
* The stock flow repairs hold at global routing and not after detailed routing, so the final extraction can take hold slack back.
* Hold repair of ``chw_drain_hold`` adds 9,810 buffers to a synthesized netlist of 19,490 cells and 40 macros (``make pnr``), because its ports, with the 50 ps minimum delay of every unit, drive the 50 ps hold time of the macros' write pins directly. In the drain checker these pins are driven from the fill's registers, with no port budget between them, and that path has not been laid out at full size.
* In a hierarchical build ``syn/soc_clock.tcl`` takes the clock pins of the hardened blocks among the sinks whose insertion delay sets the port clocks' latency, though the tree inside each block adds to it. The ports of such a build are therefore timed against a clock that differs from the one at the registers behind them. In post-processing the tree reaches the unit's own registers about 270 ps later at WC than the midpoint at BC, and about 6,100 endpoints behind its inputs need hold buffers.
* Hold is timed with 20 ps of clock uncertainty rather than the 50 ps of setup, for the reason given in ``syn/chw_top.sdc``.
* The Liberty models of the macros have one corner, a typical one for the register files, so ``make synth`` at the slow corner and the fast-corner figures of ``make pnr`` time the macros with those delays alone.
* The copy check after layout covers the PE array and the feeders at N = 4 and the depthwise window stream. The depthwise lanes are laid out one at a time, so the copies among them are checked only in the synthesized whole design (``make synth``).
* ``make gls`` runs only the smoke test, on the build without the depthwise engine, with the cells simulated without delays, so it checks the function of the netlist and not its timing.
* The equivalence checker accepts any value of the netlist where the RTL holds an unknown value, wherever synthesis finds reads that the RTL leaves undefined (reads of non-power-of-two FIFOs past their last entry, for example). The top-level build and the drain checker have such reads. The PE array has none, and its proof treats unknowns as free inputs.

Verification limits
-------------------

Tests
~~~~~

* The repair model places a held fault by its register class and physical pair and assumes that every pass detects it. It does not compute the pass's signatures, so a fault that a pass misses, or one that fails only the TRIPLE vote counts, shows as a disagreement with the model rather than being predicted. The repair tests therefore hold faults only in PEs that compute in every mode.
* The repair tests read ``REPAIR_STATUS`` after each pass while a confirm pass may run, so ``CONFIRMING`` is compared only after the last pass of a sequence.
* The PE shadow and drain cases of ``repair_pe`` hold the same register, the PE's drain stage (``drain_data_r``), in the last even row and in row 0. The PE has no separate shadow register, and the microarchitecture's fault injection points do not name this one.
* CI runs the fast list (``dv/tests_fast.txt``), and the other tests of ``dv/tests.list`` run only in ``make regress``: the soak tests, the full forms of the random and fault-injection tests, the other placements of the target layer, most mode, self-test, scrub, overlap and depthwise tests, and the default-build tests that the fast list runs at N = 4 or N = 8. "Test lists" in ``doc/testplan.rst`` names each of them with the tests of the fast list that keep its feature in CI.
* The build without TRIPLE, INT4 and the depthwise engine runs a subset of the top-level tests (``min/`` in ``dv/tests.list``). Fault injection, the alert tests, pooling and residual sweeps run on the default build only.
* At N = 4 and N = 8 the check of ``padded_s2_narrow`` that the last tile is a partial TRIPLE tile counts 16 pixels and channels as a full tile, the size at N = 32, so there it holds for any TRIPLE tile. ``unit/post`` runs at N = 32 only, so the placement of a narrow tile's channels within its word is tested at the top level alone.
* No top-level monitor checks that the copies of one output never share a register. The ``copies`` proof shows it for the array at N = 4 and ``syn/check_copies.py`` for the registers of the netlists, and the DUAL and TRIPLE flips exercise it at the top level.
* The PE's assertion that a shadow load never meets a draining result fires when a fault is injected into a last flag, so fault-injection runs on the control flags must disable it.
* The mode checkers bound into ``chw_top`` stop until the next reset once a test flips a bit in a PE or chain lane register, so the fault injection tests check the mode of no tile after their first flip. The self-test's operands and the depthwise engine's results are followed only as coming from outside the slice. The top-level check that a tag carries its tile's issue mode names a tile by its context, epoch and the low three bits of its tile number, so two tiles in flight with the same name would be confused.
* ``mode_rise_rise`` and ``mode_last_tile`` aim events at single-cycle states by cycle counts measured in an earlier run of the same job. Where the design's timing moves, such a test can miss a state, and it then fails with a message that names the state.
* ``mode_skew_flush`` flips data bits of the feeder's chain and skew registers only. A flipped flag in a chain register at the array's input reaches a PE in the REGROUP cycle itself, before the flush acts.
* ``feed_mode_flip`` runs one upset of the route mode register each from TRIPLE and from DUAL to the unused code 3 and to PERF, on one seed and in the simulator only. From its first flip it turns off the monitor assertions that a chain lane carries one tile in one mode and that a PE accumulates operands of one tile and mode, because the upset breaks both on purpose.
* ``dw_stream_flip`` turns off the depthwise assertions that the start lanes agree and that the pixels of a pair come one cycle apart, because an upset of one control copy breaks both on purpose.
* ``selftest_ctl_flip`` turns off ``a_no_job_tile_in_selftest`` of ``chw_top`` for two cycles after each flip of pass-active or of the grant, and it flips each register once per job at a random cycle, which samples the cycles of a job rather than covering them.
* ``fault_rate`` raises DUAL tiles to TRIPLE only. PERF tiles mismatch only on a parity error, which ``mode_parity_escalate`` plants through the chain and skew register probes.
* ``dw_fault_inject`` and ``dw_replay`` cannot tell an idle depthwise lane register from a busy one, so their counts include flips that landed where no operand was held.
* Under Verilator the PE and keep-register probes deposit a flip by writing the register directly, and under the simulator by a force that is released at once. Of ``top/fault_inject``, ``top/replay_escalate``, ``top/dw_stream_flip``, ``top/mode_replay_regroup`` and ``top/mode_skew_flush``, which pass in the simulator, only ``top/replay_escalate`` has run in Verilator, where it draws other random layers, so the two ways have not been compared on the same flips.
* The reference model runs the descriptors of a job one after another, so where a transfer's range error meets a compute layer in flight it gives the transfer's index, while the specification gives the oldest layer in flight. ``range_tail_jobs`` checks such a case against the specification, with a layer of about 4,600 cycles beside a 16-byte ``LOAD``.
* The output monitor of the top-level testbench credits the writes of an aborted layer that overlap the previous layer's outputs to that layer and reports them as late writes, so the ``range_tail_`` tests place consecutive cases at different bases.
* The ``range_tail_`` tests leave out strided layers whose last input row or column no window reads, since the specification does not say whether such a row counts as touched, and the ``POOL3`` and ``POOL_STRIDE2`` bits with ``POOL`` clear and the requantization fields under INT32 output, which it does not call ignored.
* The ``stop_sweep_`` tests hold ``STATUS.IDLE`` to a bound of 64 cycles after its definition holds with ``STOP`` set, and the take of a queued job after a periodic pass to 4,192 cycles, bounds of the testbench that the specification does not give. They judge layers in flight, job takes and passes by probes into the design rather than at the ports. ``STOP`` is aimed at aborts (an SLVERR read or write response, a descriptor that fails validation) at a few offsets only, and with the alert high the periodic tests run intervals of 1, 3 and 200 cycles only.
* Of the ``stop_sweep_``, ``stop_meet`` and ``selftest_periodic_`` tests, only two have run in Verilator, on the reduced build.
* ``stop_fetch_idle`` aims its ``CTRL.STOP`` writes by a count of cycles after the push, from 0 to 40. On the RTL before the mend only the writes 0 and 1 cycles after the push, and the write between the two descriptor reads of a job that crosses a 4 KiB page, met a descriptor read taken and not issued. A change of the register interface's timing can move that window, and the sweep then covers it only through the neighbouring counts.
* ``scrub_partial`` cannot aim a partial write at the cycle of a scrub write-back. It runs many partial writes into scrubbed words at the shortest interval and checks the stored data only.
* ``spad_scrub_contention`` times the scrub at the scratchpad's RAM ports, where a step's start and a scrub request are not seen. It allows 20 cycles between the first and the last read of one step, 19 for the longest wait and one for the request that follows the last grant of the step before, and on commit f0b9181 the widest step was 19 cycles, so a scrub wait one cycle longer than specified could still pass. The longest step it measured was 22 cycles against the bound of 43.
* The simulator and Verilator differ on a conditional between two string literals of different lengths passed to a constructor, which the simulator runs and Verilator translates into C++ that does not compile. The tests of ``dv/tests`` avoid the form, and no lint rule refuses it.
* The ``spad_``, ``post_`` and ``perf_`` tests of ``dv/tests/chw_tests_spad_post.svh`` have run in the simulator only. Verilator translates them, but no build of them has finished there.
* ``perf_init_sweep`` sees ``STATUS.INIT_DONE`` through register reads only, so it allows two cycles on either side of 6,144 cycles.
* The lane probe of the scratchpad tests counts a read as isolated, and so due in exactly 7 cycles, when no lane of any client made a handshake in the 64 cycles before it and no other lane one to its bank in its own cycle. Only ``perf_dma_beats`` requires that of its reads, with the scrub stopped. Every other new scratchpad and post-processing test checks only that no read returns in fewer than 7 cycles and that no response comes without a read.
* The mode, self-test, scrub, ``spad_scrub_contention`` and ``post_pool_abort`` tests find the scratchpad banks by the shape of their RAM wrappers and the feeder's registers by an instance path that contains ``feed``, so they depend on the present hierarchy and naming.
* The scratchpad unit testbench takes the cycle and row of each scrub grant from the design, to place the scrub in its own model of the words. It checks every sweep for its words, its length and the wait of each scrub access, but not the order in which a bank takes queued words and sweep steps.
* ``unit/post`` models the scratchpad's write lane buffers, and ``unit/spad`` checks ``o_pwr_grant`` against its own model of them, so the two unit tests rest on one reading of the specification. Post-processing and the scratchpad run together only in the top-level tests.
* Only a poisoned weight read of the feeder is tested with two layers in flight (``overlap_faults``). A poisoned read by the depthwise engine is run with one layer in flight (``dw_ecc_double``), and the context of a poisoned residual or parameter read in post-processing is checked in its unit test only.
* The overlapped cases of ``unit/dw`` run the same layer into both contexts with another output base, so a mix-up of the two contexts' input constants is seen only through the output addresses. Two different layers in flight are left to the top-level tests of layer overlap.
* The overlap cases of ``unit/tileseq`` run chains of layers in PERF only. Mode rises with two layers in the sequencer are exercised only by the top-level tests.
* The drain checker's capture stage asserts that no tile arrives between two row steps of the tile it drains. A tile that arrives less than N cycles after the previous one, on a row step cycle, shows only where it makes two column pairs of one hold buffer RAM write together.
* ``unit/drain_array`` never makes a tile uncorrectable and never aborts, because its sequencer model replays a twice-failed position in its own mode rather than in TRIPLE. An escalated replay in TRIPLE, with its narrower tiles, is not run in this testbench.
* ``unit/drain`` aims its floor raises more than 4 cycles before every verdict that they decide, so the cycle in which the checker compares an epoch with its floor is not pinned down more closely than that, and a depthwise cancel is not run as a case of its own.
* ``unit/drain`` aims its parity-error cases at the tag, since the checker judges a tile with a parity error as soon as its tag is present and the tile is the oldest, before its results arrive.
* ``wait_record`` does not check the interrupt of a record that was already queued behind another when it cleared ``IRQ_STATUS.JOB_DONE`` and ``JOB_ABORT``, because that clear takes the bit of every record in the queue. A record that arrives between the clear and the following read of the completion queue level goes unchecked as well.
* The default cycle watchdog of the top-level testbench (2,000,000 cycles) was set from the estimated length of the ``perf_target`` placements, not from a measured count of every test. Several tests of ``dv/tests.list`` carry limits of their own.
* ``dv/test_times.tsv``, which orders the tests of ``make test``, holds processor times from several runs on two cores of a shared machine under varying load, not from one ``make regress`` run.
* The read spans per depthwise tile, the hold of the feeder behind a depthwise layer and the self-test were reviewed after their RTL had been written (R27 to R32 in ``doc/design_review.rst``), not before.

Formal proofs
~~~~~~~~~~~~~

* The ``slice`` proof cuts the feeder's spacing counters free and assumes instead that the last operands of two tiles are at least 12 cycles apart. The ``modes`` proof shows that the feeder keeps 32 cycles, but the two proofs are joined by hand.
* The ``slice`` proof assumes that no tile is offered after an abort until the slice is idle, which ``chw_cmd`` does by holding the next layer until the compute units are idle. No assertion checks that rule.
* The ``modes`` and ``slice`` proofs assume that ``o_chain_empty`` stays high from the end of DRAIN to the flush, which only the simulation assertion in ``chw_top`` checks.
* The ``copies`` proof cuts every map copy free, so it covers every map and every change of map, and it shows that each class of PEs depends on its own copy and its own lanes. The ``map`` proof shows that one map copy or load register taking any value in any cycle changes no other class's copy and not the map in use. That the grant of the array comes only with the array empty, which keeps every tile under one map, is asserted in the simulator only (``chw_array`` and ``chw_top``).
* The helper invariants of ``slice`` ``drain`` leave out the read pointer's place in the ring, because the harness offers tiles with a pixel count of zero (see "Drain checker and replay").

Coverage
~~~~~~~~

* ``make coverage`` leaves out the lines and the cover point named in ``dv/coverage/exclusions``, each with its reason there.
* ``top/modes_n4`` runs in the shorter form of ``dv/coverage/shortened`` when ``dv/coverage/run`` runs the whole list, because its full alert layer does not finish in Verilator within the coverage time-out.
* ``make coverage`` runs the tests marked ``--random-init`` with every variable of the Verilator model drawn at random, testbench included, where the simulator randomizes only the named module.
* The cover points of the mode state machine's transitions into RUN in ``dv/coverage/chw_cov_cmd.sv`` (``c_mst_quiesce_run``, ``c_mst_drain_run``, ``c_mst_regroup_run`` and ``c_mst_resume_run``) do not require the sampled reset high. In the simulator ``top/mode_reset`` and ``top/mode_reset_r1`` can hit them across a one-cycle reset without a transition, and whether Verilator does the same has not been checked.
* The simulator does not report the hits of the ``cover property`` statements in ``chw_cmd``, so ``unit/cmd`` counts the states and transitions itself.
* ``unit/ctrl`` skips its two counter saturation cases in Verilator, because they force the counters inside ``chw_ctrl_count``, so the saturating arms of the counters reach the coverage count only through other tests.
* The cover points count hits from every test, so a point reached only in a unit testbench was checked against that unit's model, not the top-level model. ``c_replay_mismatch`` counts the escalation pulse of the drain checker, and ``c_weight_double_error`` counts a poisoned read of a weight lane, not the abort that must follow it.

Stuck-at coverage
~~~~~~~~~~~~~~~~~

* ``make stuck_at`` starts each netlist from an all-zero state, so a reset input stuck high goes unseen. It counts a PE fault as detected where any output of the PE differs, also in cycles that the drain checker ignores or that a surviving flag reaches on one drain lane alone, so its PE figure can be above what the signatures catch. It counts a stuck clock line through the flip-flops behind it, which assumes that a flip-flop without a clock edge keeps its value.
* The self-test places a fault in a column pair only through the PERF pixels of sub-pass 0 and the first mismatching channel of sub-passes 1, 3 and 4. A fault that shows only in a TRIPLE vote count or in the always-mismatching sub-passes 2 and 5 fails the pass with ``FAULT_PASS.PAIR_VALID`` clear and makes no repair, although the interface specification keeps ``PAIR_VALID`` clear only for a time-out or a stray result.
* A pass requested for a change that a parity error then drops still runs, as an ordinary pass.
* Every pass waits at the trial switch for tiles 0 to 11 to drain, also where it runs no trial part, which adds about 70 cycles to each pass.
* ``unit/safety`` plants permanent faults by physical pair, steered by its model of the physical map, as a drain lane bit held at one at the checker's input or an activation byte bit held at one at one PE of row 4. Faults in weight, product, accumulator and shadow registers are left to the top-level tests.
* ``make stuck_at`` captures the PE inputs of the first pass of ``unit/safety``, whose array has no spare pair, so every captured PE also computes the trial part. In an array with its spare, the pair that a pass's trial map skips sits out tiles 12 to 15, and its coverage in that pass rests on tiles 0 to 11 and 16 to 95 alone.
