source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# The reset net is not buffered until placement, so recovery and removal
# checks are left to the placed design. Data pins are timed here.
set sta_recovery_removal_checks_enabled 0

set report_file $::env(REPORTS_DIR)/1_3_timing.rpt

proc heading { title } {
  set channel [open $::report_file a]
  puts $channel "\n==== $title"
  close $channel
}

proc note { text } {
  puts $text
  set channel [open $::report_file a]
  puts $channel $text
  close $channel
}

close [open $report_file w]

# SUMMARY
heading "Worst slack per corner as synthesized (ps)"
foreach corner $::env(CORNERS) {
  note "$corner setup [format %.1f [sta::worst_slack -max -scene $corner]]"
  note "$corner hold [format %.1f [sta::worst_slack -min -scene $corner]]"
}

# Synthesis maps drivers too weak for their fanout. Resize them before the
# paths are listed. Without placement no buffer is inserted, so a net that
# fans out to many macro pins still shows a slew of nanoseconds. The database
# is not written back.
repair_design

heading "Worst slack per corner after electrical repair (ps)"
foreach corner $::env(CORNERS) {
  note "$corner setup [format %.1f [sta::worst_slack -max -scene $corner]]"
  note "$corner hold [format %.1f [sta::worst_slack -min -scene $corner]]"
}
heading "Setup total negative slack at WC"
report_tns -max >> $report_file
heading "Setup violations at WC"
report_check_types -scenes WC -max_delay -violators -format end >> $report_file

# PATHS
heading "Worst setup paths at WC"
report_checks -path_delay max -scenes WC -group_path_count 10 \
  -endpoint_path_count 1 -fields {fanout capacitance slew} -digits 1 \
  >> $report_file
heading "Worst setup path of each top-level instance at WC"
# Collect the end pins first, because a report clears the path ends found.
set unit_pins [dict create]
foreach path [find_timing_paths -path_delay max -scenes WC -group_path_count 200000 \
                -endpoint_path_count 1 -sort_by_slack] {
  set pin [$path pin]
  regexp {^[^/.\[]+} [get_full_name $pin] unit
  if {![dict exists $unit_pins $unit]} {
    dict set unit_pins $unit $pin
  }
}
dict for {unit pin} $unit_pins {
  report_checks -path_delay max -scenes WC -to $pin -format summary -digits 1 \
    >> $report_file
}
heading "Worst setup endpoints at WC"
report_checks -path_delay max -scenes WC -group_path_count 50 \
  -endpoint_path_count 1 -format end -digits 1 >> $report_file
heading "Worst hold paths at BC with an ideal clock"
report_checks -path_delay min -scenes BC -group_path_count 3 -digits 1 \
  >> $report_file

# CELLS
heading "Cells and LEF outline area by top-level instance (um2)"
# Cells that sit directly in the top module are counted as "top".
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set count [dict create]
set area [dict create]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set name [$inst getName]
  set unit top
  if {[string first / $name] >= 0} {
    regexp {^[A-Za-z0-9_]+} $name unit
  }
  set key [list $unit [expr { [$master isBlock] ? "macro" : "cell" }]]
  dict incr count $key
  if {![dict exists $area $key]} {
    dict set area $key 0.0
  }
  dict set area $key [expr { [dict get $area $key] + \
    double([$master getWidth]) * [$master getHeight] / $dbu / $dbu }]
}
note [format "%-24s %10s %12s %8s %14s" unit cells cell_area macros macro_area]
set totals {0 0.0 0 0.0}
foreach unit [lsort -unique [lmap key [dict keys $count] { lindex $key 0 }]] {
  set row {}
  foreach kind {cell macro} {
    set key [list $unit $kind]
    lappend row [expr { [dict exists $count $key] ? [dict get $count $key] : 0 }]
    lappend row [expr { [dict exists $area $key] ? [dict get $area $key] : 0.0 }]
  }
  note [format "%-24s %10d %12.1f %8d %14.1f" $unit {*}$row]
  set totals [lmap total $totals value $row { expr { $total + $value } }]
}
note [format "%-24s %10d %12.1f %8d %14.1f" total {*}$totals]

heading "Cell usage"
tee -quiet -append -file $report_file { report_cell_usage }
tee -quiet -append -file $report_file { report_design_area }
