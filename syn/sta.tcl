# =============================================================================
# sta.tcl
# Post-synthesis setup timing at the slow corner
# =============================================================================

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# The reset nets are not buffered until placement, so their fanout would
# swamp the report. Reset paths are timed after resizing in the layout run.
set reset_starts [concat [get_ports -quiet *rst*_n] [get_cells -quiet *rst_sync*stage_q*] [get_cells -quiet *rst_sync*filter_q*]]
if { [llength $reset_starts] > 0 } {
  set_false_path -from $reset_starts
}

# -----------------------------------------------------------------------------
# Worst paths
# -----------------------------------------------------------------------------

report_checks -path_delay max -group_path_count 1 -fields {fanout} -digits 1
report_checks -path_delay max -group_path_count 20 -endpoint_path_count 1 \
  -format end -digits 1

# -----------------------------------------------------------------------------
# Path summary
# -----------------------------------------------------------------------------

# Depth counts the cells between the launching flop or port and the endpoint
proc path_depth { path_end } {
  set depth 0
  set points [get_property $path_end points]
  foreach point $points {
    set pin [get_property $point pin]
    if { [get_property $pin direction] == "output" && ![get_property $pin is_port] } {
      incr depth
    }
  }
  set first [get_property [lindex $points 0] pin]
  if { ![get_property $first is_port] } {
    incr depth -1
  }
  return $depth
}

set path_ends [find_timing_paths -path_delay max -group_path_count 40 \
                 -endpoint_path_count 1 -unique_paths_to_endpoint -sort_by_slack]

# Path objects are reused by the next search, so the worst slack is kept now
set worst_slack ""
if { [llength $path_ends] > 0 } {
  set worst_slack [get_property [lindex $path_ends 0] slack]
}

foreach path_end $path_ends {
  puts [format "path %8.1f ps  depth %3d  %s -> %s" \
          [get_property $path_end slack] [path_depth $path_end] \
          [get_full_name [get_property $path_end startpoint]] \
          [get_full_name [get_property $path_end endpoint]]]
}

# -----------------------------------------------------------------------------
# Summary lines
# -----------------------------------------------------------------------------

set cells [get_cells *]
set flops [all_registers -cells]
set macros [get_cells -quiet -filter "ref_name =~ fake*" *]

puts [format "cells %d" [llength $cells]]
puts [format "flops %d" [llength $flops]]
puts [format "macros %d" [llength $macros]]

set failing [find_timing_paths -path_delay max -group_path_count 100000 \
               -endpoint_path_count 1 -slack_max 0]
puts [format "failing endpoints %d" [llength $failing]]

# No constrained path means nothing was timed, so no slack line is printed
if { $worst_slack != "" } {
  puts [format "worst setup slack %.1f ps" $worst_slack]
}
