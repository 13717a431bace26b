# Memory NI read packer equivalence

# The faults proved here write past the end of an array, which slang rejects
# by default. Both sides are read with -Wno-index-oob, so that such a write
# is dropped as the language defines.

[gold]
read_slang -Wno-index-oob --top bfy_noc_mem_rpack gold/rtl/noc/bfy_noc_pkg.sv gold/rtl/noc/bfy_noc_mem_rpack.sv
prep -top bfy_noc_mem_rpack
memory_map

[gate]
read_slang -Wno-index-oob --top bfy_noc_mem_rpack gate/rtl/noc/bfy_noc_pkg.sv gate/rtl/noc/bfy_noc_mem_rpack.sv
prep -top bfy_noc_mem_rpack
memory_map

# Prove every net with all its bits in one partition, to avoid the start-up
# cost of one proof per bit.
[collect bfy_noc_mem_rpack]
join *

# The wide buffer entries have no reset, and pdr took more than five minutes
# on each of them. k-induction of depth 1 runs first, since it closes a
# partition of one register stage between matched nets, and pdr decides what
# it leaves open.
[strategy kind]
use sby
engine smtbmc yices
depth 1

[strategy pdr]
use sby
engine abc pdr
timeout 600
