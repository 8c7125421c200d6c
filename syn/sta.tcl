# =============================================================================
# sta.tcl
# Post-synthesis setup timing at the slow corner
# =============================================================================

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# -----------------------------------------------------------------------------
# Reset and restart paths
# -----------------------------------------------------------------------------

# The resets are synchronous and a port restart is data, so both are timed
# as ordinary paths with no exception. Their worst paths are also listed on
# their own, from the reset pins, the flops of the reset synchronizers and
# leaves, the restart flops and the restart count bits (17 to 13) of the
# voted link state in hmk_fault.
set reset_starts [concat [get_ports -quiet *rst*_n] [get_ports -quiet restart]]
foreach cell [all_registers -cells] {
  set name [get_full_name $cell]
  if { [regexp {_rst_|restart} $name] || [regexp \
         {u_fault[./]g_port\[\d+\][./]u_state[./]copy_q\[([135]3|[135]4|[135]5|[135]6|[135]7)\]} \
         $name] } {
    lappend reset_starts $cell
  }
}
puts [format "reset and restart starts %d" [llength $reset_starts]]
if { [llength $reset_starts] > 0 } {
  set reset_ends [find_timing_paths -from $reset_starts -path_delay max \
                    -group_path_count 20 -endpoint_path_count 1 -unique_paths_to_endpoint]
  foreach path_end $reset_ends {
    puts [format "reset path %8.1f ps  %s -> %s" [get_property $path_end slack] \
            [get_full_name [get_property $path_end startpoint]] \
            [get_full_name [get_property $path_end endpoint]]]
  }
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
# Paths by register group
# -----------------------------------------------------------------------------

# Start and end points are named by the register group they sit in, so that
# the paths of one pipeline stage fall into one row. The first pattern that
# matches wins, and ports match none. The groups from request to assign are
# found in the large build only.
set register_groups {
  rx_word     {u_rx[./].*word_q}
  link_rx     {u_link[./]u_rx}
  link_tx     {u_link[./]u_tx}
  link        {u_link}
  staging     {u_inbuf[./].*(stage_q|g_vc)}
  inbuf       {u_inbuf}
  table_ram   {u_table[./].*u_ram}
  table_row   {u_table[./].*row_q}
  table       {u_table}
  route       {u_route}
  costorder   {u_costorder}
  vcalloc     {u_vcalloc}
  pick        {u_swalloc[./].*u_pick}
  swalloc     {u_swalloc}
  request     {u_switch[./](.*u_request|route_valid_q)}
  record      {u_switch[./].*(u_record|u_claim)}
  input       {u_switch[./](.*u_age|.*u_slots|u_launch|launch_word_q)}
  sub_bus     {u_subswitch[./](u_bus|bus_word_q)}
  sub_read    {u_subswitch[./](u_out[./]|out_word_q|out_age_q)}
  subswitch   {u_subswitch}
  column      {u_column}
  assign      {u_xbar[./].*u_assign}
  launch      {u_xbar[./].*(launch_q|u_select)}
  xbar_out    {u_xbar}
  outq_flag   {u_outq[./].*(u_available|u_free)}
  outq        {u_outq}
  fault       {u_fault}
  mgmt        {u_mgmt}
}

proc register_group { pin_name } {
  global register_groups
  foreach { group pattern } $register_groups {
    if { [regexp $pattern $pin_name] } {
      return $group
    }
  }
  return other
}

proc point_group { point } {
  if { [get_property $point is_port] } {
    return port
  }
  return [register_group [get_full_name $point]]
}

# Every endpoint within 100 ps of failing, worst path each
set near_ends [find_timing_paths -path_delay max -group_path_count 1000000 \
                 -endpoint_path_count 1 -unique_paths_to_endpoint -slack_max 100]

array unset group_slack
array unset group_failing
array unset group_example
foreach path_end $near_ends {
  set slack [get_property $path_end slack]
  set start [get_property $path_end startpoint]
  set end [get_property $path_end endpoint]
  set key [format "%s -> %s" [point_group $start] [point_group $end]]
  if { ![info exists group_slack($key)] || $slack < $group_slack($key) } {
    set group_slack($key) $slack
    set group_example($key) [format "%s -> %s" [get_full_name $start] [get_full_name $end]]
  }
  if { ![info exists group_failing($key)] } {
    set group_failing($key) 0
  }
  if { $slack < 0 } {
    incr group_failing($key)
  }
}

set group_rows {}
foreach key [array names group_slack] {
  lappend group_rows [list $key $group_slack($key) $group_failing($key) $group_example($key)]
}
foreach row [lsort -real -index 1 $group_rows] {
  puts [format "group %8.1f ps  failing %6d  %-26s %s" [lindex $row 1] [lindex $row 2] \
          [lindex $row 0] [lindex $row 3]]
}

# -----------------------------------------------------------------------------
# Worst slack by endpoint group
# -----------------------------------------------------------------------------

# Every endpoint is searched here, so that a stage with room shows its slack
# as well. A pipeline stage ends in one register group.
set all_ends [find_timing_paths -path_delay max -group_path_count 10000000 \
                -endpoint_path_count 1 -unique_paths_to_endpoint -slack_max 1e9]

array unset end_slack
array unset end_count
array unset end_example
foreach path_end $all_ends {
  set slack [get_property $path_end slack]
  set key [point_group [get_property $path_end endpoint]]
  if { ![info exists end_slack($key)] || $slack < $end_slack($key) } {
    set end_slack($key) $slack
    set end_example($key) [format "%s -> %s" \
                             [get_full_name [get_property $path_end startpoint]] \
                             [get_full_name [get_property $path_end endpoint]]]
  }
  incr end_count($key)
}

set end_rows {}
foreach key [array names end_slack] {
  lappend end_rows [list $key $end_slack($key) $end_count($key) $end_example($key)]
}
foreach row [lsort -real -index 1 $end_rows] {
  puts [format "endgroup %8.1f ps  endpoints %7d  %-12s %s" [lindex $row 1] [lindex $row 2] \
          [lindex $row 0] [lindex $row 3]]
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
