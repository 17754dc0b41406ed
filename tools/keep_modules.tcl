# Unit ports

# Keep the ports of every module of the netlist through all later steps
# The setting is stored in the design, so it holds in each step that reads
# the database written here. Without it the repairs share logic across the
# units and give them new ports.
set_opt_config -keep_module_ports 1
puts "keep modules: the ports of every module stay as synthesized"
