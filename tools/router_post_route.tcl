# Setup and hold are repaired once more on extracted wires, to the margins of the layout settings.
# The router's repair routes again, so the DRC report is written anew from the final wires.
repair_routed_timing -setup_margin $::env(ROUTED_SETUP_MARGIN) \
  -hold_margin $::env(ROUTED_HOLD_MARGIN) -extract_args [list -ext_model_file $::env(RCX_RULES)]
drt::check_drc -output_file $::env(REPORTS_DIR)/5_route_drc.rpt
