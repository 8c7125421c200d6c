# =============================================================================
# pnr_check.tcl
# Sign-off checks of one routed layout
# =============================================================================

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

set failures {}

proc fail { what } {
  global failures
  lappend failures $what
  puts "check FAILED: $what"
}

# -----------------------------------------------------------------------------
# Parasitics
# -----------------------------------------------------------------------------

# Timing is read from the extracted layout. Without the SPEF of the finish
# stage there is nothing to sign off.
set spef $::env(RESULTS_DIR)/6_final.spef
if { ![file exists $spef] } {
  fail "no extracted parasitics ($spef)"
} else {
  read_spef $spef
}
set_propagated_clock [all_clocks]

# -----------------------------------------------------------------------------
# Setup and hold at each corner
# -----------------------------------------------------------------------------

foreach corner $::env(CORNERS) {
  foreach {kind label} {max setup min hold} {
    set paths [find_timing_paths -path_delay $kind -scenes $corner -group_path_count 1 \
                 -sort_by_slack]
    if { [llength $paths] == 0 } {
      fail "no $label path timed at corner $corner"
      continue
    }
    # Path objects are reused by the next search, so they are read now
    set path [lindex $paths 0]
    set slack [get_property $path slack]
    set start [get_full_name [get_property $path startpoint]]
    set end [get_full_name [get_property $path endpoint]]
    set failing [llength [find_timing_paths -path_delay $kind -scenes $corner \
                            -group_path_count 100000 -endpoint_path_count 1 -slack_max 0]]
    puts [format "corner %s %s slack %.1f ps failing endpoints %d (%s -> %s)" \
            $corner $label $slack $failing $start $end]
    if { $slack < 0 } {
      fail [format "%s slack %.1f ps at corner %s" $label $slack $corner]
    }
  }
}

foreach corner $::env(CORNERS) {
  report_checks -path_delay max -scenes $corner -group_path_count 1 -digits 1
  report_checks -path_delay min -scenes $corner -group_path_count 1 -digits 1
}

# -----------------------------------------------------------------------------
# Routing
# -----------------------------------------------------------------------------

set block [ord::get_db_block]
set unrouted 0
foreach net [$block getNets] {
  if { [$net getSigType] in {POWER GROUND} } {
    continue
  }
  set terminals [expr { [llength [$net getITerms]] + [llength [$net getBTerms]] }]
  if { $terminals > 1 && [$net getWire] == "NULL" } {
    incr unrouted
  }
}
puts [format "unrouted nets %d" $unrouted]
if { $unrouted > 0 } {
  fail "$unrouted nets without a wire"
}
if { ![design_is_routed] } {
  fail "design_is_routed reports open nets"
}

# The detailed router writes its last DRC report at the end of the stage,
# empty when no violation is left
set drc_file $::env(REPORTS_DIR)/5_route_drc.rpt
set violations 0
if { ![file exists $drc_file] } {
  fail "no DRC report of the detailed router ($drc_file)"
} else {
  set channel [open $drc_file r]
  foreach line [split [read $channel] "\n"] {
    if { [string match "violation type:*" [string trim $line]] } {
      incr violations
    }
  }
  close $channel
}
puts [format "drc violations %d" $violations]
if { $violations > 0 } {
  fail "$violations router DRC violations"
}

# -----------------------------------------------------------------------------
# Summary
# -----------------------------------------------------------------------------

set instances [llength [get_cells *]]
set core [$block getCoreArea]
puts [format "instances %d core %.1f x %.1f um" $instances \
        [expr { [$core dx] / double([$block getDbUnitsPerMicron]) }] \
        [expr { [$core dy] / double([$block getDbUnitsPerMicron]) }]]

if { [llength $failures] == 0 } {
  puts "pnr check passed"
} else {
  puts [format "pnr check failed: %d of the checks above" [llength $failures]]
}
