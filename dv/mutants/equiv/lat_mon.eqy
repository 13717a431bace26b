# Latency monitor equivalence

[gold]
read_slang --top bfy_lat_mon gold/rtl/common/bfy_pkg.sv gold/rtl/common/bfy_fifo.sv gold/rtl/mon/bfy_lat_mon.sv
prep -top bfy_lat_mon
memory_map

[gate]
read_slang --top bfy_lat_mon gate/rtl/common/bfy_pkg.sv gate/rtl/common/bfy_fifo.sv gate/rtl/mon/bfy_lat_mon.sv
prep -top bfy_lat_mon
memory_map

# Keep the head valid and counted flags and their next-state logic inside
# one partition, so the proof sees that a head always loads its counted flag.
[match bfy_lat_mon]
gold-nomatch head_valid_*
gold-nomatch head_counted_*
gold-nomatch head_load
gold-nomatch head_from_start
gold-nomatch head_pop
gold-nomatch head_over

# Prove every net with all its bits in one partition, to avoid the start-up
# cost of one proof per bit.
[collect bfy_lat_mon]
join *

[strategy pdr]
use sby
engine abc pdr
