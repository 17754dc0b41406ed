# Routed timing repair

# Repair hold and setup on extracted wires once the design is routed
# The repairs before routing time the clock tree on estimated wires, which at
# the fast corner come out some 80 ps slower than the extracted ones, so the
# outputs that those repairs padded just enough miss hold after routing. The
# router writes its violations to the report that the figures are read from.
repair_routed_timing -hold_margin $::env(HOLD_SLACK_MARGIN) -setup_margin $::env(SETUP_SLACK_MARGIN) \
  -extract_args [list -ext_model_file $::env(RCX_RULES)] \
  -route_args [list -output_drc $::env(REPORTS_DIR)/5_route_drc.rpt]
