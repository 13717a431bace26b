# Hold buffer limit for timing repair

# Raise the resizer's buffer limit from 20% to 60% of the instance count
# before clock tree and global route repair. A unit that registers a wide
# bus straight from its input ports (bfy_rdata_path takes 512 bits of
# dfi_rddata into its pin flops) needs several hold buffers per bit,
# because the 50 ps minimum input delay is referenced to the ideal clock
# while the capturing flops sit 150 to 200 ps down the propagated tree.
set ::hold_buffer_percent 60

if { [info commands ::repair_timing_helper_stock] == "" } {
  rename ::repair_timing_helper ::repair_timing_helper_stock
  proc ::repair_timing_helper { args } {
    ::repair_timing_helper_stock {*}$args -max_buffer_percent $::hold_buffer_percent
  }
}
puts "hold_repair: repair_timing buffer limit ${::hold_buffer_percent}% of instances"
