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
heading "Cell usage"
tee -quiet -append -file $report_file { report_cell_usage }
tee -quiet -append -file $report_file { report_design_area }
