# hook of the layout flow after detailed routing (POST_DETAIL_ROUTE_TCL in
# syn/config.mk). no repair runs between detailed routing and the final
# report, and routed wires moved hold at the slow corner by more than the
# margin kept through the earlier repairs. this repairs hold, setup and the
# slew and load limits on extracted parasitics, the same extraction that the
# final report times, and routes again what it changed.
repair_routed_timing \
  -extract_args [list -ext_model_file $::env(RCX_RULES)] \
  -hold_margin 5
