# Lomma-HJP top-level constraints

# Times are in picoseconds and loads in femtofarads, the units of the ASAP7
# standard-cell libraries, which are read first.

# Clock
# Until the clock tree is built, the clock reaches every register at the
# latency that the tree is expected to have. The layout replaces this ideal
# latency with the propagated one after the tree.
create_clock -name clk -period 2500 [get_ports clk_i]
set_clock_latency 600 [get_clocks clk]

# Port clock
# The register slices at the ports are clocked from the same source through a
# tree like the block's own, so the port delays are given against a virtual
# clock with that tree's latency. It is given as source latency because
# latency without -source on a virtual clock is dropped once the clocks are
# propagated.
#
# One latency has to serve both corners, while the tree is about twice as
# slow at the slow corner as at the fast one. The value is the slow corner's
# tree (589 to 606 ps in the contiguous layout), so that inputs, which fan out
# widely, meet hold at both corners. Outputs are then padded for hold at the
# fast corner, one short chain per port.
create_clock -name clk_port -period 2500
set_clock_latency -source 600 [get_clocks clk_port]

# Port groups
set axil_inputs [get_ports {s_axil_*_i}]
set axil_outputs [get_ports {s_axil_*_o}]
set axi_inputs [get_ports {m_axi_*_i}]
set axi_outputs [get_ports {m_axi_*_o}]

# Host register interface
# The AXI4-Lite interconnect registers every channel at its edge, so a port
# gets the clock-to-output and wire time of that register (a fifth of the
# cycle) and leaves the rest to the block.
set_input_delay -clock clk_port -max 500 $axil_inputs
set_input_delay -clock clk_port -min 50 $axil_inputs
set_output_delay -clock clk_port -max 500 $axil_outputs
set_output_delay -clock clk_port -min -20 $axil_outputs

# Memory interface
# The memory side ends in a register slice too, with the same budget. The
# minimum input delay is the fastest clock-to-output of the sending register,
# and the minimum output delay is the hold time of the receiving one.
set_input_delay -clock clk_port -max 500 $axi_inputs
set_input_delay -clock clk_port -min 50 $axi_inputs
set_output_delay -clock clk_port -max 500 $axi_outputs
set_output_delay -clock clk_port -min -20 $axi_outputs

# Reset
# The reset goes only into the reset synchronizer, which asserts
# asynchronously. The delay keeps its release timed like any other input.
set_input_delay -clock clk_port -max 500 [get_ports rst_ni]
set_input_delay -clock clk_port -min 50 [get_ports rst_ni]

# Interrupt
# The interrupt controller samples the line with a register on this clock.
set_output_delay -clock clk_port -max 500 [get_ports irq_o]
set_output_delay -clock clk_port -min -20 [get_ports irq_o]

# Drive and load
# Inputs are driven by a small buffer and outputs drive about four gate inputs
# of the interconnect, so that port timing does not rest on ideal edges.
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [delete_from_list [all_inputs] [get_ports clk_i]]
set_load 4 [all_outputs]
