# Timing repair on extracted parasitics after detailed routing, run by laypnr as the
# flow's POST_DETAIL_ROUTE_TCL hook. The repair before routing times the clock tree on
# estimated wires, which put the clocks of deep register leaves of the depth unit up to
# 0.31 ns later than extraction does, so registers wired straight to macro data pins
# that met the 0.2 ns hold margin there missed hold by 0.02 ns once routed.
repair_routed_timing \
  -hold_margin $::env(ROUTE_HOLD_MARGIN) \
  -extract_args [list -ext_model_file $::env(RCX_RULES)]
