# Lomma-HJP clock tree hook

# Time the reset pins again
# The placement repair has buffered the reset net, so from the clock tree on
# the recovery and removal checks see the layout's own reset tree. Each step
# writes the setting into its constraints, so it holds up to the final report.
set ::sta_recovery_removal_checks_enabled 1
puts "cts: recovery and removal checks on"
