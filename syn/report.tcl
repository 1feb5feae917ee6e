# Sunfish-DSSS timing and size report

source $::env(SCRIPTS_DIR)/load.tcl

set stage $::env(SNF_STAGE)
set report $::env(SNF_REPORT)
set paths_report $::env(SNF_PATHS_REPORT)

# Hold is left out before the clock tree exists.
if {$stage eq "synth"} {
  set timed_corners $::env(CORNER)
  set checks {setup max}
} else {
  set timed_corners $::env(CORNERS)
  set checks {setup max hold min}
}

proc put {args} {
  set handle [open $::report a]
  puts $handle [join $args " "]
  close $handle
}

proc ps {time} {
  return [format %.1f [expr {[sta::time_ui_sta $time] * 1e12}]]
}

# Load the design
puts "report: loading the $stage database"
if {$stage eq "synth"} {
  load_design 1_synth.odb 1_synth.sdc
} else {
  load_design 6_final.odb 6_final.sdc
  read_spef $::env(RESULTS_DIR)/6_final.spef
}
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
close [open $report w]
close [open $paths_report w]

# Measure slack per corner
foreach corner $timed_corners {
  puts "report: slack at corner $corner"
  foreach {check min_max} $checks {
    put "== $check $corner"
    put worst_slack_ps [ps [sta::worst_slack -$min_max -corner $corner]]
    put tns_ps [ps [sta::total_negative_slack -$min_max -corner $corner]]
  }
}

# Report the worst paths
set worst [lindex $timed_corners 0]
put "== worst endpoints $worst"
report_checks -path_delay max -scenes $worst -group_path_count 5 \
  -endpoint_path_count 1 -format summary >> $report
report_checks -path_delay max -scenes $worst -group_path_count 5 \
  -endpoint_path_count 1 -fields {fanout} -digits 1 >> $paths_report

# Count cells and area
# Fill, decap and tap cells are left out.
puts "report: counting cells"
set physical_only [find_physical_only_masters]
set cells 0
set macros 0
set cell_area 0.0
set macro_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master getName] in $physical_only} { continue }
  set area [expr {double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  if {[$master isBlock]} {
    incr macros
    set macro_area [expr {$macro_area + $area}]
  } else {
    incr cells
    set cell_area [expr {$cell_area + $area}]
  }
}
put "== size"
put cells $cells
put macros $macros
put cell_area_um2 [format %.1f $cell_area]
put macro_area_um2 [format %.1f $macro_area]

if {$stage eq "pnr"} {
  # Measure the die
  # Utilization is the cell and macro area above over the core area, so fill,
  # decap and tap cells are left out of it too.
  puts "report: measuring the die"
  set die [$block getDieArea]
  set core [$block getCoreArea]
  set core_area [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]
  put "== floorplan"
  put die_width_um [format %.3f [expr {double([$die dx]) / $dbu}]]
  put die_height_um [format %.3f [expr {double([$die dy]) / $dbu}]]
  put core_area_um2 [format %.1f $core_area]
  put utilization_pct [format %.1f [expr {100.0 * ($cell_area + $macro_area) / $core_area}]]

  # Count routed nets
  # A net needs a route when it connects two or more pins.
  puts "report: counting routed nets"
  set nets 0
  set routed 0
  foreach net [$block getNets] {
    if {[$net getSigType] in {POWER GROUND}} { continue }
    set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
    if {$pins < 2} { continue }
    incr nets
    if {[$net getWire] ne "NULL"} { incr routed }
  }
  put "== routing"
  put nets $nets
  put routed_nets $routed

  # Count router DRC violations
  set drc_file $::env(REPORTS_DIR)/5_route_drc.rpt
  set handle [open $drc_file r]
  set drc_text [read $handle]
  close $handle
  set violations [regexp -all -line {^\s*violation type:} $drc_text]
  if {$violations == 0 && [string trim $drc_text] ne ""} {
    error "report: $drc_file is not empty but lists no violation type"
  }
  put drc_violations $violations
}

puts "report: written $report"
