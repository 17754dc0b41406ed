# Lomma-HJP floorplan timing

# Time data pins only until placement. The reset net is one unbuffered net to
# every register until the placement repair buffers it, so its recovery and
# removal checks would send the floorplan repair after paths that do not exist
# in the layout.
set ::sta_recovery_removal_checks_enabled 0
puts "floorplan: recovery and removal checks off until placement"
