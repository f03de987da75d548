# Power grid of a hardened block

source $::env(PLATFORM_DIR)/openRoad/pdn/BLOCK_grid_strategy.tcl

# Tie the RAM macros' M4 pins to the block's M5 stripes
define_pdn_grid -name block_macros -voltage_domains {CORE} -macro -halo {2.0 2.0 2.0 2.0} -default
add_pdn_connect -grid block_macros -layers {M4 M5}
