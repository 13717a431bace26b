# Requestor NI write packer equivalence

# The faults proved here write past the end of an array, which slang rejects
# by default. Both sides are read with -Wno-index-oob, so that such a write
# is dropped as the language defines.

[gold]
read_slang -Wno-index-oob --top bfy_noc_req_wpack gold/rtl/noc/bfy_noc_pkg.sv gold/rtl/common/bfy_fifo.sv gold/rtl/noc/bfy_noc_req_wpack.sv
prep -top bfy_noc_req_wpack
memory_map

[gate]
read_slang -Wno-index-oob --top bfy_noc_req_wpack gate/rtl/noc/bfy_noc_pkg.sv gate/rtl/common/bfy_fifo.sv gate/rtl/noc/bfy_noc_req_wpack.sv
prep -top bfy_noc_req_wpack
memory_map

# Prove every net with all its bits in one partition, to avoid the start-up
# cost of one proof per bit.
[collect bfy_noc_req_wpack]
join *

[strategy pdr]
use sby
engine abc pdr
timeout 300

# A partition that pdr leaves open after five minutes is tried with
# k-induction of depth 1, which closes a partition of one register stage
# between matched nets.
[strategy kind]
use sby
engine smtbmc yices
depth 1
