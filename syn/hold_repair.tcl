# Hold repair limit for the flow's timing repair in CTS and global route

# Every repair_timing of the step may insert as many hold buffers as the
# design has instances, instead of the default 20%. The 50 ps minimum port
# delay is well below the clock tree's insertion delay (about 390 ps at the
# slow corner in ojv_rtrk), so every flop and macro pin fed straight from a
# port needs a chain of hold buffers. In units with wide input ports
# (ojv_rtrk, ojv_agu_lfill, ojv_st) that takes more than 20% of the
# instances, and ojv_rtrk needs more than 50%. With a lower limit CTS stops
# with RSZ-0060 before hold is met. The limit bounds only the repair effort
# and changes no constraint.
if { [info commands ::ojv_repair_timing_stock] == "" } {
  rename ::repair_timing_helper ::ojv_repair_timing_stock
  proc ::repair_timing_helper { args } {
    ::ojv_repair_timing_stock -max_buffer_percent 100 {*}$args
  }
}
