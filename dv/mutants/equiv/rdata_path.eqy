# Read data path equivalence

[gold]
read_slang --top bfy_rdata_path gold/rtl/common/bfy_pkg.sv gold/rtl/common/bfy_fifo.sv gold/rtl/datapath/bfy_rdata_path.sv
prep -top bfy_rdata_path
memory_map

[gate]
read_slang --top bfy_rdata_path gate/rtl/common/bfy_pkg.sv gate/rtl/common/bfy_fifo.sv gate/rtl/datapath/bfy_rdata_path.sv
prep -top bfy_rdata_path
memory_map

# Prove every net with all its bits in one partition, to avoid the start-up
# cost of one proof per bit.
[collect bfy_rdata_path]
join *

[strategy pdr]
use sby
engine abc pdr
