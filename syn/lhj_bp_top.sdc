# Build-and-probe engine constraints

# Units are those of the ASAP7 cell libraries, which are read first:
# picoseconds and femtofarads.

# Clock
create_clock -name clk -period 2500 [get_ports clk_i]

# Port clock
# The register slices outside the engine share its clock source and a tree
# like its own, so every port delay counts from the clock pin of the last
# reset synchronizer register, a leaf of that tree. Once the tree is built,
# each corner times the ports against that pin's propagated latency at that
# corner. Before it, the pin and every register see the ideal clock at the
# edge. clk must not be given an ideal latency, because the timing engine
# leaves it out at a reference pin.
#
# Synthesis times one corner with ideal clocks and reads no reference pin.
# Where the timing engine has no scenes, the ports are therefore timed against
# a virtual clock with the same latency as the registers, the partitioner's
# slow-corner tree, which lies inside the engine's own (about 690 to 820 ps).
if {[llength [info commands get_scenes]] > 0} {
  set port_clock_pin [get_pins -quiet {u_rst_sync.sync_q[1]*/CLK}]
  if {[llength $port_clock_pin] != 1} {
    error "port clock: the clock pin of u_rst_sync.sync_q\[1\] was not found"
  }
  set port_clock [list -clock clk -reference_pin $port_clock_pin]
} else {
  create_clock -name clk_port -period 2500
  set_clock_latency 750 [get_clocks clk]
  set_clock_latency -source 750 [get_clocks clk_port]
  set port_clock [list -clock clk_port]
}

# Port groups
set axil_inputs [get_ports {s_axil_*_i}]
set axil_outputs [get_ports {s_axil_*_o}]
set axi_inputs [get_ports {m_axi_*_i}]
set axi_outputs [get_ports {m_axi_*_o}]

# Port budgets
# A register slice outside the engine takes a fifth of the cycle for its
# clock-to-output or setup time and its wire. The minimum input delay is the
# fastest clock-to-output of a flip-flop at the fast corner (DFFHQNx1,
# 32.2 ps), and the minimum output delay is the hold time of DFFHQNx1 at the
# slow corner with a clock slew of 40 ps (28.6 ps), the larger of the two
# corners.
set max_port_delay 500
set min_input_delay 32
set min_output_delay -29

# Register interface
set_input_delay {*}$port_clock -max $max_port_delay $axil_inputs
set_input_delay {*}$port_clock -min $min_input_delay $axil_inputs
set_output_delay {*}$port_clock -max $max_port_delay $axil_outputs
set_output_delay {*}$port_clock -min $min_output_delay $axil_outputs

# Memory interface
set_input_delay {*}$port_clock -max $max_port_delay $axi_inputs
set_input_delay {*}$port_clock -min $min_input_delay $axi_inputs
set_output_delay {*}$port_clock -max $max_port_delay $axi_outputs
set_output_delay {*}$port_clock -min $min_output_delay $axi_outputs

# Reset
# The reset only feeds the reset synchronizer. Its release is timed like any
# other input.
set_input_delay {*}$port_clock -max $max_port_delay [get_ports rst_ni]
set_input_delay {*}$port_clock -min $min_input_delay [get_ports rst_ni]

# Interrupt
set_output_delay {*}$port_clock -max $max_port_delay [get_ports irq_o]
set_output_delay {*}$port_clock -min $min_output_delay [get_ports irq_o]

# Drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [delete_from_list [all_inputs] [get_ports clk_i]]
set_load 4 [all_outputs]
