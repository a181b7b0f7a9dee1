# Timing repair of the CTS and global-route steps

# Setup first, with the platform's cell set, then hold, with the library's
# delay buffers (HB*xp67) allowed for that repair alone. The platform marks
# every xp67 cell don't-use, which leaves hold repair only BUFx2, about 13 ps
# at the fast corner. Every flop and macro pin fed straight from a port needs
# 250 to 350 ps of hold buffering, because the 50 ps minimum input delay is
# far below the clock tree's insertion delay, and BUFx2 chains for that filled
# the units with wide inputs (18,205 buffers in ojv_rtrk). HB4xp67 gives about
# 34 ps at the fast corner for the area of a BUFx4, twice the delay per area,
# and the resizer picks its hold buffer by delay per area.
#
# Each repair may also insert as many buffers as the design has instances,
# instead of the default 20%. The limit bounds only the repair effort and
# changes no constraint.
if { [info commands ::ojv_repair_timing_stock] == "" } {
  rename ::repair_timing_helper ::ojv_repair_timing_stock
  proc ::repair_timing_helper { args } {
    set delay_cells [get_lib_cells HB*xp67_ASAP7_75t_*]
    ::ojv_repair_timing_stock -setup -max_buffer_percent 100 {*}$args
    unset_dont_use $delay_cells
    ::ojv_repair_timing_stock -hold -max_buffer_percent 100 {*}$args
    set_dont_use $delay_cells
  }
}
