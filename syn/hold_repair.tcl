# =============================================================================
# hold_repair.tcl
# Lifts the hold buffer cap of the flow's timing repair
# =============================================================================

# Every unit port is timed against a flop on the ideal clock, while the
# flops inside are clocked through the tree, so a unit that registers its
# inputs needs delay on each of them. The stock cap of 20 percent of the
# instances stopped hold repair of hmk_xbar at CTS (RSZ-0060).
if { [info procs hmk_stock_repair_timing_helper] == "" } {
  rename repair_timing_helper hmk_stock_repair_timing_helper
  proc repair_timing_helper { args } {
    hmk_stock_repair_timing_helper {*}$args -max_buffer_percent 100
  }
}
