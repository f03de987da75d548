Known issues
============

This list holds every failing test, every missed target, every feature not built yet and every weakness found so far. ``make test`` reads the failing-test entries below (the lines that begin with a test name in double back quotes), reports those tests as known failures and does not fail on them. Any other failing test fails ``make test``.

Failing tests
-------------

None at present.

Features not built yet
----------------------

* The depthwise engine. A ``DWCONV`` descriptor ends the job with ``DESC_ERROR`` in every build, and ``CAPS[10]`` still reports the build option.
* The safety unit: the online array self-test, the scrub engine and its schedule, and the self-test counter (``CNT_SELFTEST_FAIL`` stays at zero). The scratchpad arbiters have a lowest-priority scrub port that is tied off.
* The ``coverage`` and ``formal`` make targets, ``make pnr`` and the equivalence check of the netlists.
* The check that the routed netlist keeps the registers of redundant copies apart. ``make synth`` checks the synthesized netlist.
* Stuck-at coverage of the self-test, which needs the safety unit.

Missed targets
--------------

* Timing of the whole design has not been measured since the scratchpad lanes were buffered. ``make synth`` needs about 8 GB, and three runs were stopped when the shared host ran out of memory. The path that had the least margin before, from a DMA lane's request register through a scratchpad bank arbiter into the read-lane counters of post-processing, no longer exists, because every lane's ready now comes from a register in the scratchpad.
* The units were synthesized alone (``make synth SYNTH_TOP=UNIT``) with every port budgeted 500 ps. The scratchpad (+568 ps) and the DMA (+362 ps) have no endpoint under 167 ps, a tenth of the period. The feeder keeps less than that margin. Its activation fetch lanes have about 150 paths between registers with +17 to +167 ps, from the in-image flag and the word buffer count through the step enable into the position and address registers (``y_r``, ``x_r``, ``row_addr_r``, ``pos_addr_r``). Its ``i_abort`` input misses by 24 ps under the 500 ps port budget, which is tighter than the register that drives it at the top level. Post-processing keeps less than that margin too. Its lanes have about 170 paths between registers with +65 to +167 ps, from the first product register of the requantization multiplier (``mult_s1``, ``sum_s1``) into the partial products of the next stage (``lh_s2``, ``ll_s2``), and a few in the pooling window and divider stages. Its ``i_pix`` input misses by 56 ps under the 500 ps port budget. These paths have not been pipelined yet. Place and route, timing at the fast corner and hold have not been run.

Weaknesses
----------

* Where several scratchpad banks report a corrected or uncorrectable read in the same cycle, only the lowest bank's event reaches the control interface. ``CNT_ECC_CORR`` and ``CNT_ECC_UNCORR`` can then undercount, and ``ECC_ADDR`` shows the lowest bank's word.
* The bank mapping spreads some pixel pitches badly. In the scratchpad unit test, 32 pixel bases at pitches of 120, 136 and 240 words give 7.39, 7.58 and 6.97 words per cycle on the 16 feeder lanes, below the 8 that both feeders need on average, so layers with these pitches run with feed bubbles.
* A third bit flip in a poisoned scratchpad word can make it read as a correctable word (16 of the 72 possible flips), which is beyond what SECDED covers.
* The drain checker's hold buffer (about 160 Kbit) and the pooling line buffer of post-processing are built from flip-flops, because the reference flow has only single-port SRAM macros. Together with the feeders' word buffers they make the design about 555,000 flip-flops, which dominates its area.
* ``CNT_MISMATCH`` counts the outputs of the first mismatching row of each tile, as the fault record reports them, not every mismatching output. A column of corrupted outputs counts as one.
* The top-level tests run on the default build only. The build without TRIPLE, INT4 and the depthwise engine is covered by lint, the synthesis front end and the control interface and command processor unit tests.
* The drain checker tracks the failed attempts of one tile position at a time. A failure outside that position, before all of it has retired, restarts the count, so a later failure there counts from one again.
* The drain checker compares every drained output, including rows beyond a tile's pixel count and channels beyond its channel count, so an upset there causes a replay that is not strictly needed.
* The drain checker's own control state (slot table, pointers, attempt counter) is outside the redundancy domain.
* With ``CTRL.LAYER_REPLAY`` set, every mode rise restarts the layer, escalations included.
* The completion record of a ``MISMATCH`` abort has a failing address of zero. The fault records give the tile.
* The PE's assertion that a shadow load never meets a draining result fires when a fault is injected into a last flag, so fault-injection runs on the control flags must disable it.
* A scratchpad read waits in its lane buffer while its bank serves other lanes, so its latency is not fixed. Every client tracks its reads in order, and a client built to a fixed latency would return data to the wrong place.
* Mutant 1 no longer applies. Its line, the reset of the write address valid register of the DMA write engine, moved into the skid buffer module that both DMA address channels now share, so ``make mutants`` reports it as gone. Mutant 31 is drawn from that module and runs against the same test.
* DMA strides are unsigned, so a transfer cannot step backwards through memory, and descriptor fetches take priority over transfer bursts on the read address channel.
