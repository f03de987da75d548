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
# Give the own builds of post-processing and the depthwise engine a die at 30%. At 45% the cells
# of post-processing sat in narrow channels between its 66 blocks, and global routing gave up with
# 997 tracks of overflow left, and with 423 in the depthwise engine.
ifneq ($(and $(PNR_BLOCKS),$(filter chw_post chw_dw,$(PNR_TOP))),)
export CORE_UTILIZATION  = 30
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

# Let hold repair of the hold buffer add more buffers than the stock cap. Its write ports drive
# macro pins with 50 ps of hold time directly, 2,309 endpoints missed hold before repair, and at
# the cap of 20 % of the cells repair stopped with hold at -26.3 ps at WC.
ifeq ($(PNR_TOP),chw_drain_hold)
export HOLD_BUFFER_PERCENT  = 50
export PRE_GLOBAL_ROUTE_TCL = $(SYN_DIR)/hold_buffers.tcl
endif

# Let hold repair of the scratchpad's own build add more buffers too. Its request ports feed the
# lane buffers directly, and the clock tree that spans the channel puts them 485.6 ps short of hold
# at WC in the build with the banks spread over the die.
ifneq ($(and $(PNR_BLOCKS),$(filter chw_spad,$(PNR_TOP))),)
export HOLD_BUFFER_PERCENT  = 50
export PRE_GLOBAL_ROUTE_TCL = $(SYN_DIR)/hold_buffers.tcl
endif

# Have setup repair of the scratchpad's own build aim 60 ps past zero. Its paths from the lane
# buffers through the arbiters to the bank blocks ended 45.1 ps short at WC after routing with
# repair aiming at zero.
ifneq ($(and $(PNR_BLOCKS),$(filter chw_spad,$(PNR_TOP))),)
export SETUP_SLACK_MARGIN = 60
endif

# Set the port budgets' clock to the tree's insertion delay once the tree is built. Repair waits
# for global routing, because a repair right behind the tree would still see the ideal port clock
# and pad every input and reset path for hold.
export POST_CTS_TCL           = $(SYN_DIR)/soc_clock.tcl
export SKIP_CTS_REPAIR_TIMING = 1

# Sign-off figures for syn/check_pnr.py
export POST_FINAL_REPORT_TCL = $(SYN_DIR)/signoff.tcl
