# Power grid of a unit with RAM macros beside its hardened blocks

source $::env(PLATFORM_DIR)/openRoad/pdn/BLOCKS_grid_strategy.tcl

# Tie the RAM macros' M4 pins to the unit's M5 stripes
# The stock grid ties the macros at M5 and M6 only, which suits the blocks' M5 pins but leaves
# the RAMs unpowered.
add_pdn_connect -grid ElementGrid -layers {M4 M5}
