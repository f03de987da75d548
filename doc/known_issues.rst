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

* Timing at 600 MHz before placement. The last whole-design ``make synth`` run, made before the pooling line buffer's mask pins got their own register, missed the clock by 238 ps (total negative slack 56,625 ps). Its failing paths run from the write stage's lane mask of post-processing, whose bits each drove sixteen macro mask pins unbuffered, into the pooling column history. Synthesis of ``chw_post`` alone after that change leaves one failing path of 65 ps, from the ``i_pix`` input with its 500 ps budget into the reader's address step, and synthesis of ``chw_drain`` alone meets the clock with 300 ps to spare. The whole design has not been synthesized again since. Synthesis does not buffer nets that drive many macro pins, so a macro's address, enable and mask should come from a register that drives little else. Place and route, timing at the fast corner and hold have not been run.


Weaknesses
----------

* The bank mapping spreads some pixel pitches badly. In the scratchpad unit test, 32 pixel bases at pitches of 34, 120, 136 and 240 words give 7.96, 6.42, 7.52 and 6.90 words per cycle on the 16 feeder lanes, below the 8 that both feeders need on average, so layers with these pitches run with feed bubbles.
* A third bit flip in a poisoned scratchpad word can make it read as a correctable word (16 of the 72 possible flips), which is beyond what SECDED covers.
* The Liberty models of the register-file macros (``fakeregfile_64x64``, ``fakeregfile_128x64``, ``fakeregfile_32x46``) are given at one typical corner only, so ``make synth`` times the hold buffer and the pooling line buffer with typical macro delays inside a slow-corner run.
* The Liberty and LEF files of the register-file macros do not say what the read port gives between reads or when a word is read in the cycle it is written. The simulation models in ``dv/models/`` hold the last word read and return unknown bits for the written bits of such a word. The design never reads a word in the cycle it writes it, and the RAM wrapper asserts this.
* ``CNT_MISMATCH`` counts the outputs of the first mismatching row of each tile, as the fault record reports them, not every mismatching output. A column of corrupted outputs counts as one.
* The top-level tests run on the default build only. The build without TRIPLE, INT4 and the depthwise engine is covered by lint, the synthesis front end and the control interface and command processor unit tests.
* The drain checker tracks the failed attempts of one tile position at a time. A failure outside that position, before all of it has retired, restarts the count, so a later failure there counts from one again.
* The drain checker's own control state (slot table, pointers, attempt counter) is outside the redundancy domain.
* With ``CTRL.LAYER_REPLAY`` set, every mode rise restarts the layer, escalations included.
* The completion record of a ``MISMATCH`` abort has a failing address of zero. The fault records give the tile.
* The PE's assertion that a shadow load never meets a draining result fires when a fault is injected into a last flag, so fault-injection runs on the control flags must disable it.
* DMA strides are unsigned, so a transfer cannot step backwards through memory, and descriptor fetches take priority over transfer bursts on the read address channel.
