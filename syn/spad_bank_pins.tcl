# Pins of a scratchpad bank block

# Put every port on the top edge, which faces the crossbar in the scratchpad's floorplan
set_io_pin_constraint -direction input -region top:*
set_io_pin_constraint -direction output -region top:*
puts "spad_bank_pins: every port on the top edge"
