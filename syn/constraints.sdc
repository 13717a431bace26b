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

# Bound each feed-through to its share of the cycle. The bound counts from
# the input delay to the output delay, so the share is what remains inside
# the unit.
proc bound_feedthrough { from to bound } {
  set inputs [get_ports -quiet $from]
  set outputs [get_ports -quiet $to]
  if { [llength $inputs] > 0 && [llength $outputs] > 0 } {
    set_max_delay -from $inputs -to $outputs $bound
  }
}
set split_feedthrough [expr {$clk_period * (2 * $io_max_fraction + 0.20)}]
set whole_feedthrough [expr {$clk_period * (2 * $io_max_fraction + 0.40)}]

# The port's open state passes through two units without a register, from
# the scheduler's status flops through bfy_regs and bfy_axi_port to the AXI
# ready outputs. The two units split the 40% that one feed-through would
# have between the 30% budgets, so each gets 20%.
bound_feedthrough {sched_regs_init_done sched_regs_reseq_busy} regs_port_open $split_feedthrough
bound_feedthrough {regs_port_open regs_port_drain} {s_axi_arready s_axi_awready s_axi_wready} $split_feedthrough

# The data paths decode the issue bus into their idle flags in the same
# cycle, and the write path requests a port's buffer line in the cycle of
# the WR when the DFI write delays are at their smallest. The issue bus and
# the DFI timing fields leave flops, and the flags and the line request end
# in flops of bfy_regs and the port's buffer read register, so the sides
# keep their 30% budgets and the data path keeps the 40% between them.
bound_feedthrough sched_issue* rdp_regs_idle $whole_feedthrough
bound_feedthrough sched_issue* wdp_regs_idle $whole_feedthrough
bound_feedthrough {sched_issue* cfg_dfi_timing*} {wdp_port_line_read* wdp_port_line_idx*} $whole_feedthrough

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
