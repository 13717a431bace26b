# Boundary feed-through report

source $::env(SCRIPTS_DIR)/load.tcl

set unit $::env(DESIGN_NAME)
set report_name $::env(REPORTS_DIR)/synth_feedthrough.rpt
set summary_name $::env(REPORTS_DIR)/synth_feedthrough_summary.txt
set path_limit 100000

load_design 1_synth.odb 1_synth.sdc

# drop a bit index from a port name
proc port_bus { name } {
  regsub {\[[0-9]+\]$} $name {} bus
  return $bus
}

# Find the outputs that any input reaches without a register. A path
# through an asynchronous set or reset pin goes through a flop, so it is
# not a feed-through.
proc combinational { path } {
  foreach pin [$path pins] {
    if { [regexp {/(CLK|RESETN|SETN)$} [get_full_name $pin]] } {
      return 0
    }
  }
  return 1
}

set data_inputs {}
foreach port [all_inputs] {
  if { [get_name $port] ni {clk pclk} } {
    lappend data_inputs $port
  }
}

puts "feedthrough: $unit [llength $data_inputs] data inputs, [llength [all_outputs]] outputs"
set reached {}
foreach path_end [find_timing_paths -path_delay max -unconstrained -from $data_inputs \
    -to [all_outputs] -group_path_count $path_limit -endpoint_path_count 1] {
  lappend reached [$path_end pin]
}
puts "feedthrough: $unit [llength $reached] outputs reached from an input"

# time every input to output pair, worst corner
set pairs {}
if { [llength $reached] > 0 } {
  foreach port $data_inputs {
    set paths [find_timing_paths -path_delay max -unconstrained -from $port -to $reached \
      -group_path_count $path_limit -endpoint_path_count 1]
    foreach path_end $paths {
      set path [$path_end path]
      if { ![combinational $path] } {
        continue
      }
      set cells {}
      foreach pin [$path pins] {
        set name [get_full_name $pin]
        if { [string first / $name] >= 0 } {
          lappend cells [file dirname $name]
        }
      }
      set delay [expr { [$path arrival] - [[$path start_path] arrival] }]
      lappend pairs [list [get_full_name $port] [get_full_name [$path_end pin]] \
        [llength [lsort -unique $cells]] $delay]
    }
  }
}

# one line per bit pair
set report [open $report_name w]
puts $report "from to cells delay_ps"
foreach pair [lsort -real -decreasing -index 3 $pairs] {
  lassign $pair from to cells delay
  puts $report "$from $to $cells [sta::format_time $delay 1]"
}
close $report

# one line per bus pair with its worst bit
set summary [open $summary_name w]
puts $summary "unit from to bit_pairs max_cells max_delay_ps"
array set count {}
array set depth {}
array set worst {}
foreach pair $pairs {
  lassign $pair from to cells delay
  set key [list [port_bus $from] [port_bus $to]]
  if { ![info exists count($key)] } {
    set count($key) 0
    set depth($key) 0
    set worst($key) $delay
  }
  incr count($key)
  set depth($key) [expr { max($depth($key), $cells) }]
  set worst($key) [expr { max($worst($key), $delay) }]
}
foreach key [lsort [array names count]] {
  puts $summary "$unit [lindex $key 0] [lindex $key 1] $count($key) $depth($key) [sta::format_time $worst($key) 1]"
}
close $summary
puts "feedthrough: $unit [llength $pairs] input to output bit pairs, [array size count] bus pairs"
puts "feedthrough: reports in $report_name and $summary_name"
