# Sourced by the flow before CTS and before global routing (PRE_CTS_TCL,
# PRE_GLOBAL_ROUTE_TCL). repair_timing stops with RSZ-0060 once its hold
# buffers reach a share of the design's instances, 20 % by default. Every
# registered output needs about 70 ps of delay at BC for the SDC's 50 ps
# hold at the receiver and the 20 ps uncertainty, so the register block and
# the LLR buffer reach that share before the 25 ps repair margin. The flow's
# helper takes no setting for the share, so it is wrapped here to pass one
# (PNR_HOLD_BUFFER_PERCENT).
if {[info commands orfs_repair_timing_helper] eq ""} {
  rename repair_timing_helper orfs_repair_timing_helper
  proc repair_timing_helper { args } {
    orfs_repair_timing_helper -max_buffer_percent $::env(PNR_HOLD_BUFFER_PERCENT) {*}$args
  }
}
