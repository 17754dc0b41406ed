# Build-and-probe engine constraints

# Units are those of the ASAP7 cell libraries, which are read first:
# picoseconds and femtofarads.

# Clock
# The ideal clock arrives at every register with the latency expected of the
# clock tree. Layout swaps it for the propagated latency once the tree exists.
create_clock -name clk -period 2500 [get_ports clk_i]
set_clock_latency 600 [get_clocks clk]

# Port clock
# The register slices outside the engine share its clock source and a tree of
# the same depth, so port delays refer to a virtual clock with that latency.
# The latency is set as source latency, because plain latency on a virtual
# clock is lost when the clocks become propagated. The engine has not been
# laid out, so the value is the partitioner's slow-corner tree until it is.
create_clock -name clk_port -period 2500
set_clock_latency -source 600 [get_clocks clk_port]

# Port groups
set axil_inputs [get_ports {s_axil_*_i}]
set axil_outputs [get_ports {s_axil_*_o}]
set axi_inputs [get_ports {m_axi_*_i}]
set axi_outputs [get_ports {m_axi_*_o}]

# Register interface
# Each AXI4-Lite channel is registered at the interconnect edge. A port is
# given a fifth of the cycle for that register and its wire.
set_input_delay -clock clk_port -max 500 $axil_inputs
set_input_delay -clock clk_port -min 50 $axil_inputs
set_output_delay -clock clk_port -max 500 $axil_outputs
set_output_delay -clock clk_port -min -20 $axil_outputs

# Memory interface
# The AXI4 read and write ports end in register slices with the same budget.
# The minimum delays are the fastest clock-to-output of the sender and the
# hold time of the receiver.
set_input_delay -clock clk_port -max 500 $axi_inputs
set_input_delay -clock clk_port -min 50 $axi_inputs
set_output_delay -clock clk_port -max 500 $axi_outputs
set_output_delay -clock clk_port -min -20 $axi_outputs

# Reset
# The reset only feeds the reset synchronizer. Its release is timed like any
# other input.
set_input_delay -clock clk_port -max 500 [get_ports rst_ni]
set_input_delay -clock clk_port -min 50 [get_ports rst_ni]

# Interrupt
set_output_delay -clock clk_port -max 500 [get_ports irq_o]
set_output_delay -clock clk_port -min -20 [get_ports irq_o]

# Drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [delete_from_list [all_inputs] [get_ports clk_i]]
set_load 4 [all_outputs]
