# Lomma-HJP unit constraints

# A unit synthesized alone for its equivalence proof gets the clock of the top
# level and the port budget of its AXI ports on every port, so that synthesis
# builds a netlist like the one it builds inside the block. Times are in
# picoseconds and loads in femtofarads.

# Clock
create_clock -name clk -period 2500 [get_ports clk_i]

# Ports
set unit_inputs [delete_from_list [all_inputs] [get_ports clk_i]]
set_input_delay -clock clk -max 500 $unit_inputs
set_input_delay -clock clk -min 50 $unit_inputs
set_output_delay -clock clk -max 500 [all_outputs]
set_output_delay -clock clk -min -20 [all_outputs]

# Drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $unit_inputs
set_load 4 [all_outputs]
