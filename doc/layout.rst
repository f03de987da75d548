Layout
======

The layout is signed off unit by unit. ``make pnr`` places and routes every unit that ``chw_top`` instantiates, each by the stock OpenROAD flow scripts on ASAP7 from the one layout configuration ``syn/config.mk`` and the one constraints file ``syn/chw_top.sdc``, whose port rules apply to whatever ports the module has. A unit of at most about 40,000 cells is laid out whole at full size. A larger unit is laid out at N = 4 where that brings it under the limit, and otherwise by its sub-units at full size, and then once more whole, with its largest sub-units placed in it as hardened blocks. The top level itself, with the wiring between the units, is not laid out (see ``doc/known_issues.rst``).

``PNR_BUILDS`` lists the builds, all of those below unless you set it. A module name alone stands for the module at full size, ``MODULE:N`` for the module at a reduced array size, and ``MODULE:P=V,...`` for a module with the parameters given. ``MODULE+SUB+SUB:P=V...`` stands for the unit with the sub-units named after it hardened, and runs those block builds first. ``PNR_CORES`` (4 unless set) caps the threads. The units are laid out as follows:

.. list-table::
   :header-rows: 1

   * - Unit
     - Laid out
     - Builds (``PNR_BUILDS``)
   * - ``chw_ctrl``
     - whole, full size
     - ``chw_ctrl``
   * - ``chw_cmd``
     - whole, full size
     - ``chw_cmd``
   * - ``chw_dma``
     - by sub-units at full size: both burst splitters (one build), the read and write engines, the scratchpad lanes and the funnel
     - ``chw_dma_burst``, ``chw_dma_rd``, ``chw_dma_lanes``, ``chw_dma_funnel``, ``chw_dma_wr``
   * - ``chw_spad``
     - by sub-units at full size: one of the 16 banks with its six ``fakeram7_2048x39`` macros, one bank's arbiter, the scrub and the init sweep
     - ``chw_spad_bank``, ``chw_spad_arb``, ``chw_spad_scrub``, ``chw_spad_init``
   * - ``chw_dw``
     - by sub-units at full size: one of the 32 lanes, the fetch, the sequencer, the window stream, and the line buffer with its 128 ``fakeram7_256x32`` macros
     - ``chw_dw_lane``, ``chw_dw_fetch``, ``chw_dw_seq``, ``chw_dw_stream``, ``chw_dw_line``
   * - ``chw_layer_ctl``
     - whole, full size
     - ``chw_layer_ctl``
   * - ``chw_tileseq``
     - whole, full size
     - ``chw_tileseq``
   * - ``chw_feed``
     - whole at N = 4
     - ``chw_feed:4``
   * - ``chw_safety``
     - whole, full size
     - ``chw_safety``
   * - ``chw_safety_steer``
     - whole, full size
     - ``chw_safety_steer``
   * - ``chw_array``
     - whole at N = 4
     - ``chw_array:4``
   * - ``chw_drain``
     - whole at N = 4, and its hold buffer at full size with its 40 ``fakeregfile_64x64`` macros
     - ``chw_drain:4``, ``chw_drain_hold``
   * - ``chw_post``
     - by sub-units at full size: the input buffer, the context, slots, multiplier sequencer, step, reader, tap, writer and tracker, one of the 32 lanes and one of their 32 pooling units, and the line buffer with its 64 ``fakeram7_256x32`` macros
     - ``chw_post_input``, ``chw_post_ctx``, ``chw_post_slots``, ``chw_post_mulseq``, ``chw_post_step``, ``chw_post_reader``, ``chw_post_tap``, ``chw_post_writer``, ``chw_post_track``, ``chw_post_lane``, ``chw_post_pool``, ``chw_post_line``

Hierarchical builds
-------------------

The four units that are larger than the limit (``chw_dma``, ``chw_spad``, ``chw_dw`` and ``chw_post``) each have a hierarchical build, which lays out the unit's own logic (run FIFOs, lane buffers, bank selects, crossbars, lane fan-out) together with its smaller sub-units, and places its large sub-units in it as hardened blocks. It runs in three steps.

#. Each hardened sub-unit is laid out alone as a block (``_block`` in its folder name) and must pass every check below. A block is routed on M1 to M5 only, and its power grid (``syn/pdn_block.tcl``) has its supply pins on M5 and ties the pins of any RAM macro inside it, so that the unit's grid and wires can pass over it on M6 and M7. The flow's ``generate_abstract`` step then writes the block's LEF abstract and one timing model for each corner.
#. The unit is synthesized with the hardened sub-units as black boxes. A sub-unit that the unit instantiates with several sets of parameters is hardened once for each set, and ``syn/name_blocks.py`` names each instance's block after its values (``chw_spad_bank_bank3`` for ``BANK = 3``).
#. The unit is laid out with the blocks as macros under the flow's power grid for blocks, with each block timed by its own model at both corners. The equivalence checker proves the routed netlist of the unit equal to the unit's RTL with the hardened sub-units as black boxes, which it compares at their pins. The block builds prove the inside of each block.

The flow's own ``BLOCKS`` variable is not used, because it reads one typical-corner model per block, while these builds time two corners. The block builds are separate from the sub-unit builds in the table above, which are routed up to M7 under the general power grid.

.. list-table::
   :header-rows: 1

   * - Unit
     - Hardened blocks
     - Laid out in the unit's build
     - Build (``PNR_BUILDS``)
   * - ``chw_dma``
     - ``chw_dma_wr``, ``chw_dma_lanes``
     - the DMA's own logic, both burst splitters, the read engine and the funnel
     - ``chw_dma+chw_dma_wr+chw_dma_lanes``
   * - ``chw_spad``
     - the 16 banks (one block for each ``BANK``), ``chw_spad_scrub``
     - the scratchpad's own logic (lane buffers, encoders, the 16 arbiters, crossbar, read return) and the init sweep
     - ``chw_spad+chw_spad_bank:BANK=0+...+chw_spad_bank:BANK=15+chw_spad_scrub``
   * - ``chw_post``
     - ``chw_post_lane`` and ``chw_post_pool`` (one block each, placed 32 times), ``chw_post_reader``
     - the unit's own logic and the lanes wrapper, the input buffer, context, slots, multiplier sequencer, step, tap, writer and tracker, and the line buffer ``chw_post_line`` with its 64 ``fakeram7_256x32`` macros
     - ``chw_post+chw_post_lane+chw_post_pool+chw_post_reader:N=32``
   * - ``chw_dw``
     - the 32 lanes (one block for each ``LANE``), ``chw_dw_fetch``, the line buffer ``chw_dw_line``
     - the engine's own logic, the sequencer and the window stream
     - ``chw_dw+chw_dw_lane:LANE=0,N=32+...+chw_dw_fetch:N=32+chw_dw_line:N=32``

With these builds every module of these four units is laid out in some build, and every repeated sub-unit that carries parameters is laid out once for each set of values. ``chw_post_lane`` and ``chw_post_pool`` are laid out once and placed as the same block in each of their places. The scratchpad's arbiters are laid out within its own logic, next to the crossbar, and ``chw_spad_arb`` alone in its own build of the first table. A block that is routed already is reused, as described in ``doc/known_issues.rst``, and its checks run again.

The scratchpad's build has a floorplan of its own, which ``syn/config.mk`` selects. Each bank block gets a tall die of about 104 by 385 um, with its six RAM macros in three columns and two rows at the bottom (``syn/spad_bank_macros.tcl``) and every port on its top edge (``syn/spad_bank_pins.tcl``). The unit gets a die of 860 by 980 um, in which ``syn/spad_floorplan.tcl`` places banks 0 to 7 in a row along the bottom edge and banks 8 to 15 mirrored along the top edge, so that the ports of every bank face a channel of about 200 um between the rows. The channel holds the lane buffers, the arbiters, the crossbar and the read return, with the scrub block at its centre. No bank lies between the crossbar and another bank, because the unit cannot buffer a wire over a block. ``syn/spad_pins.tcl`` brings the clock in at the middle of the left edge, level with the channel, and the pin placer spreads the other ports along the edges, one per track at most. Hold repair of the unit may add buffers up to half its cells (``syn/hold_buffers.tcl``).

The hierarchical builds of the DMA and post-processing meet every criterion (see "Results"). Those of the scratchpad and the depthwise engine do not, and ``make pnr`` fails on them (``doc/known_issues.rst``). In the depthwise engine's build ``syn/check_copies.py`` checks the window stream, which it lays out, and every lane is a block of its own.

Sign-off checks
---------------

A build passes when all of these hold:

* ``syn/check_pnr.py`` reads the routed layout's reports and finds every net routed with no open wiring, no DRC violation left by the router, and no negative setup or hold slack at the slow (``WC``) and fast (``BC``) corners after extraction. A missing report or a line it cannot parse fails the check.
* The equivalence checker proves the routed netlist equal to the RTL of the same build. Only a proof passes, and no answer within the time budget fails.
* ``syn/check_copies.py`` finds the registers of redundant copies apart in the routed netlist of the PE array (every PE hop), the feeders (both chain lanes of every row and column) and the depthwise window stream (both stages of every lane control copy). Other builds hold none of the registers that it names, and the target says so. The copies of the depthwise lanes sit in separate lane instances, which only ``make synth`` checks, on the whole design.

Constraints
-----------

``syn/chw_top.sdc`` sets a 1,667 ps clock (600 MHz) with 50 ps of uncertainty for setup and 20 ps for hold. A hold check compares a clock edge with itself, so the jitter in the setup figure does not apply to it, and the tree's skew is timed once the tree is built. Every input and output port has a maximum (500 ps) and a minimum (50 ps) delay, given against a virtual clock that stands for the clock as the SoC delivers it (``clk_soc_in`` for inputs, ``clk_soc_out`` for outputs). The SoC balances its tree to the insertion delay of this block, so the flip-flops beyond the ports switch with the ones inside, not with the ideal edge at ``i_clk``. The virtual clocks are ideal until the tree is built. Then ``syn/soc_clock.tcl`` gives them a source latency equal to the midpoint of the tree's insertion delay, and timing repair waits until global routing, so that it sees these budgets. The input clock takes the midpoint at WC as its late latency, for setup, and the midpoint at BC as its early latency, for hold. The output clock takes the midpoint at BC for both, because an output's hold check reads the late latency. This times output setup at WC against a clock that is early by the gap between the corners (46 ps in ``chw_ctrl``, 63 ps in the feeders at N = 4), which is pessimistic. Hold repair keeps 20 ps in hand, because the final extraction can take back some of the slack that repair leaves. In ``chw_drain_hold`` and ``chw_post_line`` the write ports drive the macros' pins, which need 50 ps of hold time, and in ``chw_post_line`` also its 2,048 wait registers, directly. The tree of post-processing over its blocks reaches its registers about 270 ps later at WC than the midpoint of its tree at BC, which the input ports' hold checks take, so about 6,100 endpoints behind its inputs need padding. ``syn/hold_buffers.tcl`` therefore lets hold repair of these three builds add buffers up to 50% of the cells, where the stock flow stops at 20%. Post-processing over its blocks also bounds the skew of its clock tree to 80 ps (``CTS_ARGS``), because the unbounded tree spent 386 ps of skew on timing and reached the unit's own registers up to 950 ps late at WC, and it keeps 200 ps of setup slack and 30 ps of hold slack in hand in timing repair, because its input paths carry hold buffers and lost up to 56 ps of setup slack from global routing to the final extraction Hold repair keeps every path's setup slack above that margin, so ``syn/hold_buffers.tcl`` runs hold repair a second time with a setup margin of zero (``HOLD_SETUP_MARGIN``), which pads the line buffer's paths from its wait registers to the RAMs' data pins. It lays out the line buffer's RAM macros in its own logic, so ``syn/pdn_unit.tcl`` ties their M4 pins to its M5 stripes beside the grid for its blocks. Macros keep a 10 um halo, since every macro has all its pins on its left edge. Pins may take every track of the pin layers, the self-test steering (``chw_safety_steer``), whose 3,847 ports set its size, gets a die at 8% utilization so that its edge holds them, and a build of the two-port RAM wrapper, which is macros with almost no cells, gets a die of five times their area. The two line buffers, whose ``fakeram7_256x32`` macros have their pins 0.528 um apart, keep a 4 um halo at 30% utilization. The depthwise engine's own build places its blocks by ``syn/dw_place.tcl`` on a die at 40%. The line buffer sits in the middle with eight lanes on each side, each lane 40 um off it and centred on the stretch of its edge where ``syn/dw_line_pins.tcl`` puts that lane's read bytes, and the fetch block sits in the lower left corner of the lanes' ring, next to the line buffer's write pins. The engine's clock tree is built to the clock pins of its blocks, not to the registers inside them, and the line-buffer block bounds the skew of its own tree to 60 ps.

The reset ``i_rst_n`` has a maximum input delay of 100 ps instead (the clock-to-output delay of a flip-flop at the slow corner, about 70 ps, and a short wire), because it comes from the SoC's reset synchronizer flip-flop on the same clock and gates the AXI ready and valid, interrupt and error outputs combinationally, so that they are low in every cycle of reset. There are two exceptions. ``i_rad_alert`` is asynchronous and enters through a two-flop synchronizer in ``chw_ctrl``, so no path from it is timed. Only that asynchronous input carries the name. ``chw_cmd`` and ``chw_safety`` take the synchronized level on ``i_rad_alert_sync``, which is timed like any other input. The reset is not timed during synthesis, where its fan-out is not yet buffered, and is timed in layout.

Results
-------

The table gives the result of each build of ``make pnr``, with the cells and flip-flops of its synthesized netlist before layout adds its buffers. Slacks are read after the final extraction, and every build that reached it routed every net with no open wiring. The builds ran on commit f0b9181 in two runs of ``make pnr`` side by side with ``PNR_CORES=2``, except the following. ``chw_safety_steer`` ran on commit 959e46f, which added it. ``chw_dw_fetch``, whose tile ready leaves out the abort and drop of the same cycle, ran on commit c804b60, ``chw_post_reader``, with its residual bytes from registers, on commit cec4221, and ``chw_post_line``, whose hold repair may add buffers up to 50% of the cells, on commit 756b378 and again on commit 9b4c274 with the same figures. The later commits change the RTL of the scratchpad's own logic, the residual reader, the depthwise engine's own logic and its fetch, and they give ``chw_fifo`` an option for a registered head that only the residual reader sets. The other builds were not laid out again after those changes.

.. list-table::
   :header-rows: 1

   * - Build
     - Cells
     - Flip-flops
     - Setup slack WC, BC (ps)
     - Hold slack WC, BC (ps)
     - Router DRC violations
     - Equivalence
     - Result
   * - ``chw_ctrl``
     - 11,696
     - 2,656
     - +405.0, +484.2
     - +29.8, +20.2
     - 0
     - proved
     - met
   * - ``chw_tileseq``
     - 23,414
     - 6,262
     - +352.1, +464.8
     - +43.8, +17.0
     - 0
     - proved
     - met
   * - ``chw_array:4``
     - 20,681
     - 2,582
     - +663.3, +926.3
     - +61.6, +18.2
     - 0
     - proved
     - met
   * - ``chw_feed:4``
     - 37,582
     - 8,873
     - +437.3, +485.5
     - +43.3, +18.3
     - 0
     - proved
     - met
   * - ``chw_dma_burst``
     - 743
     - 123
     - +512.8, +558.8
     - +39.9, +20.8
     - 0
     - proved
     - met
   * - ``chw_dma_rd``
     - 11,326
     - 3,099
     - +405.0, +483.5
     - +32.2, +18.9
     - 0
     - proved
     - met
   * - ``chw_dma_lanes``
     - 23,240
     - 6,076
     - +368.2, +465.7
     - +36.2, +19.2
     - 0
     - proved
     - met
   * - ``chw_dma_funnel``
     - 4,458
     - 577
     - +442.9, +514.7
     - +28.9, +20.9
     - 0
     - proved
     - met
   * - ``chw_dma_wr``
     - 37,106
     - 10,310
     - +404.7, +477.7
     - +44.4, +19.8
     - 0
     - proved
     - met
   * - ``chw_spad_bank``
     - 2,686 and six ``fakeram7_2048x39``
     - 577
     - +682.0, +818.6
     - +61.5, +15.0
     - 0
     - proved
     - met
   * - ``chw_spad_arb``
     - 437
     - 31
     - +281.8, +447.8
     - +58.3, +25.4
     - 0
     - proved
     - met
   * - ``chw_spad_scrub``
     - 4,489
     - 895
     - +753.9, +906.0
     - +31.4, +19.9
     - 0
     - proved
     - met
   * - ``chw_spad_init``
     - 78
     - 14
     - +928.6, +1036.7
     - +48.0, +24.3
     - 0
     - proved
     - met
   * - ``chw_dw_lane``
     - 4,525
     - 495
     - +749.0, +895.8
     - +46.8, +19.8
     - 0
     - proved
     - met
   * - ``chw_dw_fetch``
     - 30,730
     - 8,040
     - +381.1, +472.6
     - +31.9, +18.3
     - 0
     - proved
     - met
   * - ``chw_dw_seq``
     - 23,319
     - 4,575
     - +341.8, +450.2
     - +36.2, +17.9
     - 0
     - proved
     - met
   * - ``chw_dw_stream``
     - 3,325
     - 788
     - +461.0, +521.5
     - +30.1, +19.4
     - 0
     - proved
     - met
   * - ``chw_dw_line``
     - 20,785 and 128 ``fakeram7_256x32``
     - 4,491
     - +250.8, +503.7
     - +36.5, +17.3
     - 0
     - proved
     - met
   * - ``chw_cmd``
     - 12,103
     - 3,103
     - +277.2, +424.6
     - +27.9, +18.6
     - 0
     - proved
     - met
   * - ``chw_layer_ctl``
     - 8,121
     - 1,288
     - +346.5, +468.2
     - +31.4, +19.6
     - 0
     - proved
     - met
   * - ``chw_safety``
     - 24,951
     - 5,451
     - +375.2, +465.7
     - +47.6, +18.1
     - 0
     - proved
     - met
   * - ``chw_safety_steer``
     - 1,811
     - 130
     - +462.3, +525.7
     - +46.5, +42.5
     - 0
     - proved
     - met
   * - ``chw_drain:4``
     - 21,582
     - 4,644
     - +654.6, +836.1
     - +51.3, +18.7
     - 0
     - proved
     - met
   * - ``chw_drain_hold``
     - 19,530 and 40 ``fakeregfile_64x64``
     - 0
     - +242.8, +616.5
     - +36.6, +42.9
     - 0
     - proved
     - met
   * - ``chw_post_input``
     - 9,067
     - 2,295
     - +477.3, +528.8
     - +13.5, +19.0
     - 0
     - proved
     - met
   * - ``chw_post_ctx``
     - 3,101
     - 708
     - +708.8, +900.4
     - +25.1, +22.6
     - 0
     - proved
     - met
   * - ``chw_post_slots``
     - 192
     - 18
     - +428.8, +519.1
     - +39.7, +23.3
     - 0
     - proved
     - met
   * - ``chw_post_mulseq``
     - 546
     - 86
     - +853.8, +969.4
     - +32.1, +18.7
     - 0
     - proved
     - met
   * - ``chw_post_step``
     - 1,587
     - 120
     - +304.6, +458.6
     - +47.4, +20.8
     - 0
     - proved
     - met
   * - ``chw_post_reader``
     - 35,927
     - 8,840
     - +231.5, +393.0
     - +40.2, +18.0
     - 0
     - proved
     - met
   * - ``chw_post_tap``
     - 190
     - 26
     - +375.3, +487.6
     - +29.2, +21.5
     - 0
     - proved
     - met
   * - ``chw_post_writer``
     - 6,929
     - 1,822
     - +454.8, +518.7
     - +43.6, +19.8
     - 0
     - proved
     - met
   * - ``chw_post_track``
     - 2,271
     - 424
     - +732.8, +894.5
     - +28.9, +21.1
     - 0
     - proved
     - met
   * - ``chw_post_lane``
     - 9,327
     - 945
     - +487.0, +771.6
     - +44.3, +19.2
     - 0
     - proved
     - met
   * - ``chw_post_pool``
     - 982
     - 109
     - +501.9, +561.5
     - +56.5, +20.4
     - 0
     - proved
     - met
   * - ``chw_post_line``
     - 11,043 and 64 ``fakeram7_256x32``
     - 2,194
     - +15.2, +413.8
     - +60.9, +21.5
     - 0
     - proved
     - met

``syn/check_copies.py`` passed in the same runs on the routed netlists of the PE array at N = 4 (32 of 32 groups, the 24 PEs with the four map copies and the four load registers), the feeders at N = 4 (8 of 8 chain-lane pairs) and the depthwise window stream (16 of 16 control copy stages). The run of ``chw_post_line`` on commit 756b378 inserted 16,606 hold buffers.

The hierarchical builds ran with ``PNR_CORES=3`` as ``make pnr`` with ``PNR_BUILDS`` set to each unit's build of the table in "Hierarchical builds". Their cells and flip-flops are those of the unit's own netlist, without the blocks. The rows of blocks with several sets of parameters give the range of cells and the worst slack over the set.

.. list-table::
   :header-rows: 1

   * - Build
     - Cells
     - Flip-flops
     - Setup slack WC, BC (ps)
     - Hold slack WC, BC (ps)
     - Router DRC violations
     - Equivalence
     - Result
   * - ``chw_dma_wr`` block
     - 37,106
     - 10,310
     - +389.6, +464.8
     - +32.1, +19.0
     - 0
     - proved
     - met
   * - ``chw_dma_lanes`` block
     - 23,240
     - 6,076
     - +360.7, +461.9
     - +34.5, +20.7
     - 0
     - proved
     - met
   * - ``chw_dma`` over its two blocks
     - 24,026
     - 5,767
     - +223.1, +596.4
     - +62.4, +19.5
     - 0
     - proved, 2 boxes at their pins
     - met
   * - ``chw_spad_bank`` blocks, ``BANK`` 0 to 15
     - 2,617 to 2,706 and six ``fakeram7_2048x39`` each
     - 577
     - +558.3, +731.1
     - +36.4, +13.1
     - 0 in each
     - proved, 16 of 16
     - met
   * - ``chw_spad_scrub`` block
     - 4,489
     - 895
     - +756.4, +905.2
     - +32.9, +19.8
     - 0
     - proved
     - met
   * - ``chw_spad`` over its blocks
     - 57,415
     - 5,788
     - -34.3, +365.5
     - +64.1, +19.3
     - 0
     - proved, 17 boxes at their pins
     - missed
   * - ``chw_post_lane`` block
     - 9,327
     - 945
     - +481.2, +768.4
     - +42.0, +18.4
     - 0
     - proved
     - met
   * - ``chw_post_pool`` block
     - 982
     - 109
     - +513.4, +562.7
     - +56.3, +20.1
     - 0
     - proved
     - met
   * - ``chw_post_reader:N=32`` block
     - 35,927
     - 8,840
     - +195.7, +356.7
     - +34.8, +18.7
     - 0
     - proved
     - met
   * - ``chw_post`` over its blocks, with the line buffer and its 64 ``fakeram7_256x32``
     - 41,120
     - 9,553
     - +28.3, +271.9
     - +72.2, +10.8
     - 0
     - proved, 129 boxes at their pins
     - met
   * - ``chw_dw_lane`` blocks, ``LANE`` 0 to 31
     - 4,525 to 7,020
     - 495 to 1,545
     - +741.9, +895.1
     - +40.3, +16.8
     - 0 in each
     - proved, 32 of 32
     - met
   * - ``chw_dw_fetch:N=32`` block
     - 30,730
     - 8,040
     - +353.4, +457.4
     - +30.0, +18.8
     - 0
     - proved
     - met
   * - ``chw_dw_line:N=32`` block
     - 20,785 and 128 ``fakeram7_256x32``
     - 4,491
     - +70.6, +255.5
     - +51.6, +13.6
     - 0
     - proved, 128 boxes at their pins
     - met
   * - ``chw_dw`` over its blocks
     - 35,038
     - 7,480
     - none, none
     - none, none
     - none
     - not run
     - missed, global routing gave up after design repair with 206,139 tracks of overflow

The DMA rows ran on commit 210490e, with the DMA's wait for the scratchpad's range checks. The scratchpad's blocks ran on commit cff8fd2, and its own build with the settings of commit 7657fcf, where setup repair aims 120 ps past zero, reusing the blocks of the same files and running their checks again. Hold repair added 17,349 buffers. The post-processing blocks ran on commit cec4221, and the unit's own build with the settings of commit 7657fcf, reusing the blocks and running their checks again. The second hold repair that ``HOLD_SETUP_MARGIN`` asks for inserted 17,588 hold buffers. The depthwise rows ran on commit 2ca43dc, with the line buffer on one-port macros. Its lane blocks were laid out on earlier commits with the same lane RTL, and its fetch and line-buffer blocks on the RTL and block settings of that commit, and the unit's build reused them and ran their checks again. ``doc/known_issues.rst`` lists the post-processing and depthwise unit builds, with what was tried.

Gate-level simulation
---------------------

``make gls`` runs the top-level smoke test on the synthesized netlist of the top level at N = 4 without the depthwise engine, with the ASAP7 cell models (timing paths and checks off) and the macro models of ``dv/models``. The wrapper ``dv/gls/chw_top.sv`` takes the place of the RTL top and checks that every valid, ready, interrupt and error output is known from the first cycle after reset. The test runs twice, once with the netlist starting from unknown values and once from a random two-state start, and both must pass. The testbench's probes into the RTL hierarchy are left out, so the output and tile monitors see nothing, and the test is checked by its memory comparison and completion records alone. ``dv/gls/run NETLIST OUTDIR TEST SEED`` runs one test alone, and with ``+gates_dump=FILE``, ``+gates_dump_from=CYCLE`` and ``+gates_dump_cycles=COUNT`` behind it dumps the netlist over a window of cycles after reset, to trace unknown values.
