source $::env(PLATFORM_DIR)/openRoad/pdn/BLOCKS_grid_strategy.tcl

# the fakeram power pins are M4 rails, which the platform's macro grid leaves unconnected
add_pdn_connect -grid {ElementGrid} -layers {M4 M5}
