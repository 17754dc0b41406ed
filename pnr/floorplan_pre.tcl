# Lomma-HJP floorplan hook

# Time data pins only until placement. The reset net is one unbuffered net to
# every register until the placement repair buffers it, so its recovery and
# removal checks would send the floorplan repair after paths that do not exist
# in the layout.
set ::sta_recovery_removal_checks_enabled 0
puts "floorplan: recovery and removal checks off until placement"

# Keep the logic behind unit outputs
# The flow removes logic whose outputs are not used before it builds the
# floorplan. In a netlist that keeps its units as modules, that logic includes
# the drivers of unit outputs that lhj_top leaves unread or that the reading
# unit ignores, and those outputs would be left undriven, so the routed unit
# could no longer be proved equal to its RTL. The step is replaced with a
# message here, which keeps a few hundred cells that drive nothing.
if {[info commands eliminate_dead_logic] ne "" && [info commands flow_eliminate_dead_logic] eq ""} {
  rename eliminate_dead_logic flow_eliminate_dead_logic
  proc eliminate_dead_logic {args} {
    puts "floorplan: the logic behind unit outputs is kept"
  }
}
