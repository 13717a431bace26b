# Command generator equivalence

# Build one bank group of two banks, the smallest build in which every timer
# index of the module is in range. The fault lies in first_phase, which
# depends only on NUM_PHASE and not on the bank count.
[gold]
read_slang --top bfy_cmd_gen -G NUM_BG_P=1 -G BANKS_PER_BG_P=2 gold/rtl/common/bfy_pkg.sv gold/rtl/common/bfy_fifo.sv gold/rtl/sched/bfy_cmd_gen.sv
prep -top bfy_cmd_gen
memory_map

[gate]
read_slang --top bfy_cmd_gen -G NUM_BG_P=1 -G BANKS_PER_BG_P=2 gate/rtl/common/bfy_pkg.sv gate/rtl/common/bfy_fifo.sv gate/rtl/sched/bfy_cmd_gen.sv
prep -top bfy_cmd_gen
memory_map

# Prove every net with all its bits in one partition, to avoid the start-up
# cost of one proof per bit.
[collect bfy_cmd_gen]
join *

[strategy pdr]
use sby
engine abc pdr
