# Timing of a synthesized unit

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

set unit $::env(DESIGN_NAME)
set report_name $::env(REPORTS_DIR)/synth_timing.rpt
set summary_name $::env(REPORTS_DIR)/synth_timing_summary.txt
set path_limit 10000

# Time the clock path groups only, which hold register data pins and
# outputs. Before placement the reset nets are unbuffered, so recovery and
# removal checks in the asynchronous group mean nothing yet.
set groups {}
foreach clock [all_clocks] {
  lappend groups [get_name $clock]
}
if { [llength $groups] == 0 } {
  puts "synth_timing: no clock in $unit"
  exit 1
}

set report [open $report_name w]
set summary [open $summary_name w]
puts $summary "unit corner check worst_slack_ps failing_endpoints"

foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    puts "synth_timing: $unit $corner $check"

    # find the worst path per endpoint
    set paths [find_timing_paths -path_delay $delay -corner $corner -path_group $groups \
      -group_path_count $path_limit -endpoint_path_count 1 -sort_by_slack]
    if { [llength $paths] == 0 } {
      puts "synth_timing: no $check path found at $corner in $unit"
      exit 1
    }
    set worst [sta::format_time [[lindex $paths 0] slack] 1]

    # count the failing endpoints
    set failing 0
    foreach path $paths {
      if { [$path slack] < 0 } {
        incr failing
      }
    }
    if { $failing == $path_limit } {
      set failing ">=$path_limit"
    }
    puts $summary "$unit $corner $check $worst $failing"
    puts "synth_timing: $unit $corner $check worst slack $worst ps, $failing failing endpoints"
  }

  # write the worst setup paths in full
  close $report
  set report [open $report_name a]
  puts $report "== $unit corner $corner, worst setup paths to data pins and outputs"
  close $report
  report_checks -path_delay max -corner $corner -path_group $groups -group_path_count 20 \
    -endpoint_path_count 1 -fields {fanout} -digits 1 >> $report_name
  set report [open $report_name a]
  puts $report "== $unit corner $corner, worst hold paths to data pins and outputs"
  close $report
  report_checks -path_delay min -corner $corner -path_group $groups -group_path_count 5 \
    -endpoint_path_count 1 -digits 1 >> $report_name
  set report [open $report_name a]
}

close $report
close $summary

# record cell count and area
report_design_area
puts "synth_timing: reports in $report_name and $summary_name"
