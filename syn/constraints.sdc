# Butterfly-DMC timing constraints

# clock periods in ps
set clk_period 2727
set pclk_period 5000

# boundary budgets
set io_max_fraction 0.30
set input_min_delay 50
set output_min_delay 0
set port_load 2.0
set port_driver BUFx2_ASAP7_75t_R

# create the core clock
create_clock -name clk -period $clk_period [get_ports clk]

# Create pclk only where the unit has the APB half. Every unit shares this
# file, and most have no pclk port.
set apb_clock_ports [get_ports -quiet pclk]
if { [llength $apb_clock_ports] > 0 } {
  create_clock -name pclk -period $pclk_period $apb_clock_ports
}

# split the ports by domain
set clock_ports [get_ports -quiet {clk pclk}]
set apb_inputs [get_ports -quiet {presetn apb_*}]
set apb_outputs {}
foreach port [all_outputs] {
  if { [string match apb_* [get_name $port]] } {
    lappend apb_outputs $port
  }
}

set core_inputs {}
foreach port [all_inputs] {
  set name [get_name $port]
  if { $name in {clk pclk presetn} || [string match apb_* $name] } {
    continue
  }
  lappend core_inputs $port
}

set core_outputs {}
foreach port [all_outputs] {
  if { ![string match apb_* [get_name $port]] } {
    lappend core_outputs $port
  }
}

# drive and load every port
set_driving_cell -lib_cell $port_driver [concat $core_inputs $apb_inputs]
set_load $port_load [all_outputs]

# core boundary delays
set core_io_max [expr {$clk_period * $io_max_fraction}]
if { [llength $core_inputs] > 0 } {
  set_input_delay -clock clk -max $core_io_max $core_inputs
  set_input_delay -clock clk -min $input_min_delay $core_inputs
}
if { [llength $core_outputs] > 0 } {
  set_output_delay -clock clk -max $core_io_max $core_outputs
  set_output_delay -clock clk -min $output_min_delay $core_outputs
}

# APB boundary delays
if { [llength $apb_clock_ports] > 0 } {
  set apb_io_max [expr {$pclk_period * $io_max_fraction}]
  set_input_delay -clock pclk -max $apb_io_max $apb_inputs
  set_input_delay -clock pclk -min $input_min_delay $apb_inputs
  set_output_delay -clock pclk -max $apb_io_max $apb_outputs
  set_output_delay -clock pclk -min $output_min_delay $apb_outputs

  # Bound every path between the two domains to one core period instead of
  # cutting it. The crossing carries a toggle through a two-flop synchronizer
  # and a request or response word that is held stable while the toggle
  # travels. The word is captured at least two destination edges after the
  # toggle arrives, so one core period of skew against the toggle is safe,
  # and it also bounds the core reset reaching the pclk reset synchronizer.
  set_max_delay -ignore_clock_latency -from [get_clocks pclk] -to [get_clocks clk] $clk_period
  set_max_delay -ignore_clock_latency -from [get_clocks clk] -to [get_clocks pclk] $clk_period

  # The two clocks have no phase relation, so a hold check between them
  # has no meaning. The synchronizer's first flop absorbs the violation.
  set_false_path -hold -from [get_clocks pclk] -to [get_clocks clk]
  set_false_path -hold -from [get_clocks clk] -to [get_clocks pclk]
}
