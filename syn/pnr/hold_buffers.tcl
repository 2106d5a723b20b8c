# Sourced before clock tree synthesis and global routing. A unit with RAM
# macros needs a hold buffer on nearly every macro data pin, because the
# macros hold for 50 ps, and that is past the flow's default limit of new
# buffers (20 percent of the cells), so we raise the limit.
if {[llength [info procs zl2_repair_timing_helper]] == 0} {
  rename repair_timing_helper zl2_repair_timing_helper
  proc repair_timing_helper {args} {
    zl2_repair_timing_helper {*}$args -max_buffer_percent 60
  }
}
