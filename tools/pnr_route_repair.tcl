# Routed timing repair

# Repair setup and hold once more on parasitics extracted from the routed
# wires, because the last repair of the stock flow works on global routes and
# the detailed wires of a unit with thousands of flop outputs at its ports
# take a few picoseconds of hold back. The reroutes write the flow's DRC report.
repair_routed_timing \
  -hold_margin 5 \
  -extract_args [list -ext_model_file $::env(RCX_RULES)] \
  -route_args [list -output_drc $::env(REPORTS_DIR)/5_route_drc.rpt]
