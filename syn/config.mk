# Layout configuration of Chindwin-NPU for the OpenROAD flow on ASAP7
#
# The Makefile's pnr target sets PNR_TOP to the module laid out, PNR_NETLIST to the synthesized
# netlist of one build and SYN_DIR to this folder.

export PLATFORM    = asap7
export DESIGN_NAME = $(PNR_TOP)

export VERILOG_FILES       = $(PNR_NETLIST)
export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export SDC_FILE            = $(SYN_DIR)/chw_top.sdc

include $(SYN_DIR)/macros.mk

# Slow and fast corners
export CORNER        = WC
export CORNERS       = WC BC
export WC_LIB_FILES  = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES  = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Keep a hardened sub-unit below M6 and give it power pins on M5, so that the unit's grid and
# wires can pass over it
ifeq ($(PNR_STYLE),block)
export PDN_TCL           = $(SYN_DIR)/pdn_block.tcl
export MAX_ROUTING_LAYER = M5
endif

# Hardened sub-units, each from the abstract of its own routed block build under PNR_BLOCK_HOME.
# The flow's BLOCKS variable is not used, because it reads one typical library per block, and the
# abstract of a build timed at two corners has one library for each.
ifneq ($(PNR_BLOCKS),)
export PDN_TCL = $(PLATFORM_DIR)/openRoad/pdn/BLOCKS_grid_strategy.tcl
endif

# Power the line buffer's RAMs, which post-processing lays out in its own logic
ifneq ($(and $(PNR_BLOCKS),$(filter chw_post,$(PNR_TOP))),)
export PDN_TCL = $(SYN_DIR)/pdn_unit.tcl
endif
block_results = $(PNR_BLOCK_HOME)/$(1)_block/flow/results/$(PLATFORM)/$(1)/base
export ADDITIONAL_LEFS += $(foreach block,$(PNR_BLOCKS),$(call block_results,$(block))/$(block).lef)
export ADDITIONAL_GDS  += $(foreach block,$(PNR_BLOCKS),$(call block_results,$(block))/6_final.gds)
WC_LIB_FILES += $(foreach block,$(PNR_BLOCKS),$(call block_results,$(block))/$(block)_WC.lib)
BC_LIB_FILES += $(foreach block,$(PNR_BLOCKS),$(call block_results,$(block))/$(block)_BC.lib)

# Floorplan
export CORE_UTILIZATION  = 45

# Give the line buffers, which are macros with almost no cells, a die of five times their area.
# At the general utilization the halos of their 16 macros did not fit, and the router still had
# 3,915 violations between the macros and the 3,089 ports after four iterations.
ifneq ($(filter chw_ram_1r1w,$(PNR_TOP)),)
export CORE_UTILIZATION  = 20
endif
# Give the own build of post-processing a die at 30%. At 45% its cells sat in narrow channels
# between its 66 blocks, and global routing gave up with 997 tracks of overflow left.
ifneq ($(and $(PNR_BLOCKS),$(filter chw_post,$(PNR_TOP))),)
export CORE_UTILIZATION  = 30
endif

# Place the depthwise engine's blocks by script, the lanes around the line buffer facing the pins
# of their read bytes, and give it a die at 40%, which leaves room round the ring for the unit's
# own logic and ports.
#
# Build the engine's clock tree to the clock pins of its blocks, not to the registers inside them.
# Balanced to the line buffer's registers, which its own tree reaches at 668 ps at WC, the tree
# reached the unit's registers at about 1,150 ps at WC, and the inputs missed hold at WC by the gap
# between the corners.
ifneq ($(and $(PNR_BLOCKS),$(filter chw_dw,$(PNR_TOP))),)
export CORE_UTILIZATION    = 40
export MACRO_PLACEMENT_TCL = $(SYN_DIR)/dw_place.tcl
export CTS_ARGS            = -sink_clustering_enable -repair_clock_nets -no_insertion_delay
endif

# Give the scratchpad's own build a die of 860 x 980 um with its banks in two rows along a central
# channel (syn/spad_floorplan.tcl) and its clock pin level with the channel (syn/spad_pins.tcl).
# The 16 bank blocks of 104 x 385 um leave a channel of 206 um for the crossbar. With the banks
# spread by the macro placer, wires from the arbiters to the banks crossed other banks unbuffered,
# and setup missed by 1.9 ns. The other 5,110 ports are placed by the pin placer, one per track at
# most. With them packed in the middle of the top and bottom edges, where a port can only leave
# over a bank on M7, 2,005 nets met 1,356 tracks and global routing gave up.
ifneq ($(and $(PNR_BLOCKS),$(filter chw_spad,$(PNR_TOP))),)
export CORE_UTILIZATION     =
export DIE_AREA             = 0 0 860 980
export CORE_AREA            = 2 2 858 978
export MACRO_PLACEMENT_TCL  = $(SYN_DIR)/spad_floorplan.tcl
export PRE_IO_PLACEMENT_TCL = $(SYN_DIR)/spad_pins.tcl
endif

# The line buffers on one-port macros hold 64 and 128 fakeram7_256x32, whose pins lie 0.528 um
# apart, so a halo of 4 um is enough. At 12% and 10 um the die was so wide that the clock tree's
# insertion delay at WC passed the ports' hold budget by 79 ps.
ifneq ($(filter chw_dw_line% chw_post_line%,$(PNR_TOP)),)
export CORE_UTILIZATION  = 30
export MACRO_PLACE_HALO  = 4 2
endif
# Give the self-test steering, whose 3,847 ports are its size, a die that holds a pin on every
# track. At the general utilization its edge held 2,068 of them.
ifeq ($(PNR_TOP),chw_safety_steer)
export CORE_UTILIZATION  = 8
endif

# Give the depthwise line buffer block the pin places that the depthwise engine's block placement
# expects, and bound the skew of its clock tree. With skew on purpose the tree reached its registers
# at up to 798 ps at WC, 252 ps after the RAMs, so its reads left the block late, and setup missed
# inside it with the pins in their places.
ifneq ($(and $(filter block,$(PNR_STYLE)),$(filter chw_dw_line%,$(PNR_TOP))),)
export IO_CONSTRAINTS       = $(SYN_DIR)/dw_line_pins.tcl
export PRE_IO_PLACEMENT_TCL = $(SYN_DIR)/dw_line_pins.tcl
export CTS_ARGS             = -sink_clustering_enable -repair_clock_nets -max_skew 60
endif
export CORE_ASPECT_RATIO = 1

# Give each bank block of the scratchpad a tall die with its ports on the top edge, so that the
# scratchpad's floorplan can line the banks up along a central channel with their ports facing it.
# The six RAM macros take the lower part in three columns and two rows.
ifneq ($(filter chw_spad_bank_bank%,$(PNR_TOP)),)
export CORE_UTILIZATION     = 54
export CORE_ASPECT_RATIO    = 3.84
export MACRO_PLACEMENT_TCL  = $(SYN_DIR)/spad_bank_macros.tcl
export PRE_IO_PLACEMENT_TCL = $(SYN_DIR)/spad_bank_pins.tcl
endif
export CORE_MARGIN       = 2
export PLACE_DENSITY     = 0.55

# Allow a pin on every track of the pin layers. The depthwise fetch has 5,705 ports, more than a
# die of its size holds at the default of every second track.
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# Timing repair. Hold slack fell by up to 11 ps from global routing to the final extraction, so
# hold repair keeps 20 ps in hand.
export HOLD_SLACK_MARGIN  = 20
export SETUP_SLACK_MARGIN = 0

# Keep 200 ps of setup in hand in post-processing over its blocks. Its input paths carry hold
# buffers at both ends, and from global routing to the final extraction their slack fell from
# 0 to -56.3 ps at WC, and with 100 ps in hand it ended at -19.7 ps.
ifneq ($(and $(PNR_BLOCKS),$(filter chw_post,$(PNR_TOP))),)
export SETUP_SLACK_MARGIN = 200
endif

# Keep 30 ps of hold in hand there too. The line buffer's paths from its wait registers to the
# RAMs' data pins need the second hold repair below as well.
ifneq ($(and $(PNR_BLOCKS),$(filter chw_post,$(PNR_TOP))),)
export HOLD_SLACK_MARGIN = 30
endif

# Let hold repair of the hold buffer, the pooling line buffer and post-processing over its blocks
# add more buffers than the stock cap. Their write ports drive macro pins with 50 ps of hold time
# and wait registers directly, and at the cap of 20 % of the cells repair stopped with hold at
# -26.3 ps and -111.8 ps at WC, with 2,309 and 2,178 endpoints short before repair. Post-processing
# holds the pooling line buffer, and its tree is so deep that about 5,500 endpoints behind its
# inputs need padding.
ifneq ($(filter chw_drain_hold chw_post_line chw_post,$(PNR_TOP)),)
export HOLD_BUFFER_PERCENT  = 50
export PRE_GLOBAL_ROUTE_TCL = $(SYN_DIR)/hold_buffers.tcl
endif

# Let a second hold repair of post-processing over its blocks take setup slack down to zero. With
# the 200 ps setup margin below, repair left the line buffer's paths from its wait registers to the
# RAMs' data pins, whose setup slack is under 200 ps, at -5.2 ps of hold at BC.
ifneq ($(and $(PNR_BLOCKS),$(filter chw_post,$(PNR_TOP))),)
export HOLD_SETUP_MARGIN = 0
endif

# Bound the skew of post-processing's clock tree. Unbounded, the tree spent 386 ps of skew on
# timing and reached the registers of the unit's own logic up to 950 ps late at WC, against a port
# clock at the tree's midpoint, and paths from and to the ports missed by up to 218 ps.
ifneq ($(and $(PNR_BLOCKS),$(filter chw_post,$(PNR_TOP))),)
export CTS_ARGS = -sink_clustering_enable -repair_clock_nets -max_skew 80
endif

# Let hold repair of the scratchpad's own build add more buffers too. Its request ports feed the
# lane buffers directly, and the clock tree that spans the channel puts them 485.6 ps short of hold
# at WC in the build with the banks spread over the die.
ifneq ($(and $(PNR_BLOCKS),$(filter chw_spad,$(PNR_TOP))),)
export HOLD_BUFFER_PERCENT  = 50
export PRE_GLOBAL_ROUTE_TCL = $(SYN_DIR)/hold_buffers.tcl
endif

# Have setup repair of the scratchpad's own build aim 120 ps past zero. Its paths from the lane
# buffers through the arbiters to the bank blocks ended 45.1 ps short at WC after routing with
# repair aiming at zero, and 34.3 ps short with 120 ps.
ifneq ($(and $(PNR_BLOCKS),$(filter chw_spad,$(PNR_TOP))),)
export SETUP_SLACK_MARGIN = 120
endif

# Set the port budgets' clock to the tree's insertion delay once the tree is built. Repair waits
# for global routing, because a repair right behind the tree would still see the ideal port clock
# and pad every input and reset path for hold.
export POST_CTS_TCL           = $(SYN_DIR)/soc_clock.tcl
export SKIP_CTS_REPAIR_TIMING = 1

# Sign-off figures for syn/check_pnr.py
export POST_FINAL_REPORT_TCL = $(SYN_DIR)/signoff.tcl
