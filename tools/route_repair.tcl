# Routed timing repair

# Repair hold and setup on extracted wires once the design is routed
# The repairs before routing time the clock tree on estimated wires, which at
# the fast corner come out about 100 ps slower than the extracted ones, so the
# outputs that those repairs padded just enough miss hold after routing. The
# flow clears its repair margins before this step, so the hold margin of
# pnr/config.mk (10 ps) is given here again. The router writes its violations
# to the report that the figures are read from.
if {![info exists ::env(RCX_RULES)] || ![file exists $::env(RCX_RULES)]} {
  utl::error FLW 721 "route repair: the extraction rules are not set"
}
repair_routed_timing -hold_margin 10 -setup_margin 0 \
  -extract_args [list -ext_model_file $::env(RCX_RULES)] \
  -route_args [list -output_drc $::env(REPORTS_DIR)/5_route_drc.rpt]
