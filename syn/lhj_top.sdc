# Lomma-HJP top-level constraints

# Times are in picoseconds and loads in femtofarads, the units of the ASAP7
# standard-cell libraries, which are read first.

# Clock
create_clock -name clk -period 2500 [get_ports clk_i]

# Port groups
set axil_inputs [get_ports {s_axil_*_i}]
set axil_outputs [get_ports {s_axil_*_o}]
set axi_inputs [get_ports {m_axi_*_i}]
set axi_outputs [get_ports {m_axi_*_o}]

# Host register interface
# The AXI4-Lite interconnect registers every channel at its edge, so a port
# gets the clock-to-output and wire time of that register (a fifth of the
# cycle) and leaves the rest to the block.
set_input_delay -clock clk -max 500 $axil_inputs
set_input_delay -clock clk -min 50 $axil_inputs
set_output_delay -clock clk -max 500 $axil_outputs
set_output_delay -clock clk -min -20 $axil_outputs

# Memory interface
# The memory side ends in a register slice too, with the same budget. The
# minimum input delay is the fastest clock-to-output of the sending register,
# and the minimum output delay is the hold time of the receiving one.
set_input_delay -clock clk -max 500 $axi_inputs
set_input_delay -clock clk -min 50 $axi_inputs
set_output_delay -clock clk -max 500 $axi_outputs
set_output_delay -clock clk -min -20 $axi_outputs

# Reset
# The reset goes only into the reset synchronizer, which asserts
# asynchronously. The delay keeps its release timed like any other input.
set_input_delay -clock clk -max 500 [get_ports rst_ni]
set_input_delay -clock clk -min 50 [get_ports rst_ni]

# Interrupt
# The interrupt controller samples the line with a register on this clock.
set_output_delay -clock clk -max 500 [get_ports irq_o]
set_output_delay -clock clk -min -20 [get_ports irq_o]

# Drive and load
# Inputs are driven by a small buffer and outputs drive about four gate inputs
# of the interconnect, so that port timing does not rest on ideal edges.
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [delete_from_list [all_inputs] [get_ports clk_i]]
set_load 4 [all_outputs]
