# Unit ports

# Keep the ports of every module of the netlist through all later steps
# The setting is stored in the design, so it holds in each step that reads
# the database written here. Without it the repairs share logic across the
# units and give them new ports.
set_opt_config -keep_module_ports 1
puts "keep modules: the ports of every module stay as synthesized"

# Keep the logic of every module as synthesized
# A rebuilt cone may read a unit input that carries the same signal as the
# one that the RTL reads, which holds in the block but not in the unit alone,
# so the routed unit could no longer be proved equal to its RTL.
set_opt_config -keep_logic 1
puts "keep modules: no step swaps pins or rebuilds logic"
