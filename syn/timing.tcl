# Unit timing at both corners

source $::env(SCRIPTS_DIR)/load.tcl

set unit $::env(DESIGN_NAME)
set stage $::env(TIMING_STAGE)
set report_name $::env(REPORTS_DIR)/${stage}_timing.rpt
set summary_name $::env(REPORTS_DIR)/${stage}_timing_summary.txt
set path_limit 10000

# load the netlist of the stage
if { $stage == "synth" } {
  load_design 1_synth.odb 1_synth.sdc
} elseif { $stage == "place" } {
  load_design 3_place.odb 3_place.sdc
  estimate_parasitics -placement
} elseif { $stage == "final" } {
  load_design 6_final.odb 6_final.sdc
  set_propagated_clock [all_clocks]
  set spef_name $::env(RESULTS_DIR)/6_final.spef
  if { ![file exists $spef_name] } {
    puts "timing: no extracted parasitics for $unit"
    exit 1
  }
  read_spef $spef_name

  # count signal nets with two or more pins and no routed wire
  set unrouted 0
  foreach net [[ord::get_db_block] getNets] {
    if { [$net getSigType] in {POWER GROUND} } {
      continue
    }
    set pin_count [expr { [llength [$net getITerms]] + [llength [$net getBTerms]] }]
    if { $pin_count > 1 && [$net getWire] == "NULL" } {
      incr unrouted
    }
  }
} else {
  puts "timing: unknown stage $stage"
  exit 1
}

set clocks {}
foreach clock [all_clocks] {
  lappend clocks [get_name $clock]
}
if { [llength $clocks] == 0 } {
  puts "timing: no clock in $unit"
  exit 1
}

# After synthesis, time the clock path groups only, which hold register
# data pins and outputs, and the bounded crossing paths. The reset nets are
# not buffered yet, so recovery and removal checks mean nothing there.
set group_args {}
if { $stage == "synth" } {
  # Drop recovery and removal checks as well, because a bounded crossing
  # path ends at the reset pin of a synchronizer and is otherwise timed as
  # a recovery check through the unbuffered reset net.
  set ::sta_recovery_removal_checks_enabled 0

  set groups $clocks
  if { [llength $clocks] > 1 } {
    lappend groups "path delay"
  }
  set group_args [list -path_group $groups]
}

set report [open $report_name w]
set summary [open $summary_name w]
puts $summary "unit corner check worst_slack_ps failing_endpoints"
if { $stage == "final" } {
  puts $summary "$unit all unrouted_nets $unrouted -"
  puts "timing: $unit unrouted nets $unrouted"
}
close $report

foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    puts "timing: $unit $stage $corner $check"

    # find the worst path per endpoint
    set paths [find_timing_paths -path_delay $delay -corner $corner {*}$group_args \
      -group_path_count $path_limit -endpoint_path_count 1 -sort_by_slack]
    if { [llength $paths] == 0 } {
      puts "timing: no $check path found at $corner in $unit"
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
    puts "timing: $unit $stage $corner $check worst slack $worst ps, $failing failing endpoints"
  }

  # write the worst paths in full
  set report [open $report_name a]
  puts $report "== $unit $stage corner $corner, worst setup paths"
  close $report
  report_checks -path_delay max -corner $corner {*}$group_args -group_path_count 20 \
    -endpoint_path_count 1 -fields {fanout} -digits 1 >> $report_name
  set report [open $report_name a]
  puts $report "== $unit $stage corner $corner, worst hold paths"
  close $report
  report_checks -path_delay min -corner $corner {*}$group_args -group_path_count 5 \
    -endpoint_path_count 1 -digits 1 >> $report_name
}

close $summary
puts "timing: reports in $report_name and $summary_name"
