Known issues
============

This list holds every failing test, every missed target, every feature not built yet and every weakness found so far. ``make test`` reads the failing-test entries below (the lines that begin with a test name in double back quotes), reports those tests as known failures and does not fail on them. Any other failing test fails ``make test``.

Failing tests
-------------

None at present.

Features not built yet
----------------------

* The depthwise engine. A ``DWCONV`` descriptor ends the job with ``DESC_ERROR`` in every build, and ``CAPS[10]`` still reports the build option.
* The safety unit: the online array self-test, the scrub schedule and the self-test counter (``CNT_SELFTEST_FAIL`` stays at zero). Until the schedule is built, the top level runs the scrub at an interval of 1,024 cycles, the reset value of ``SCRUB_INTERVAL``, and ``SCRUB_SWEEPS`` stays at zero.
* The ``coverage`` and ``formal`` make targets, ``make pnr`` and the equivalence check of the netlists.
* The check that the routed netlist keeps the registers of redundant copies apart. ``make synth`` checks the synthesized netlist.
* Stuck-at coverage of the self-test, which needs the safety unit.

Waived mutants
--------------

``make mutants`` reads the entries below and reports these mutants as waived instead of failing on them. At most two may be listed.

* ``mutant 32``: the mutated loop over the banks runs one step past the last bank, where every read and write falls outside its array and is dropped, so the logic does not change. eqy proves the mutant equal to the design with ``dv/mutants/m32.eqy``.

Missed targets
--------------

* None measured as missed. Timing at 600 MHz is met only before placement (``make synth``), and with a thin margin: the worst path, at +19 ps, runs from a DMA lane's request register through a scratchpad bank arbiter into the read-lane counters of post-processing, because a lane's ready depends on the other lanes' requests to the same bank. Place and route, timing at the fast corner and hold have not been run.

Weaknesses
----------

* Where several scratchpad banks report a corrected or uncorrectable read in the same cycle, only the lowest bank's event reaches the control interface. ``CNT_ECC_CORR`` and ``CNT_ECC_UNCORR`` can then undercount, and ``ECC_ADDR`` shows the lowest bank's word.
* The bank mapping spreads some pixel pitches badly. In the scratchpad unit test, 32 pixel bases at pitches of 34, 120, 136 and 240 words give 7.96, 6.42, 7.52 and 6.90 words per cycle on the 16 feeder lanes, below the 8 that both feeders need on average, so layers with these pitches run with feed bubbles.
* A third bit flip in a poisoned scratchpad word can make it read as a correctable word (16 of the 72 possible flips), which is beyond what SECDED covers.
* The command processor takes the failing address of a poison abort from the last uncorrectable scratchpad event. Where the scrub finds an uncorrectable word between a client's poisoned read and the abort, the completion record shows the scrub's word instead.
* The scratchpad unit testbench takes the cycle and row of each scrub grant from the design, to place the scrub in its own model of the words. It checks every sweep for its words, its length and the wait of each scrub access, but not the order in which a bank takes queued words and sweep steps.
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
* DMA strides are unsigned, so a transfer cannot step backwards through memory, and descriptor fetches take priority over transfer bursts on the read address channel.
