# Router equivalence

# The faults proved here write past the end of an array, which slang rejects
# by default. Both sides are read with -Wno-index-oob, so that such a write
# is dropped as the language defines.

[gold]
read_slang -Wno-index-oob --top bfy_noc_router gold/rtl/noc/bfy_noc_pkg.sv gold/rtl/noc/bfy_noc_router.sv
prep -top bfy_noc_router
memory_map

[gate]
read_slang -Wno-index-oob --top bfy_noc_router gate/rtl/noc/bfy_noc_pkg.sv gate/rtl/noc/bfy_noc_router.sv
prep -top bfy_noc_router
memory_map

# Prove every net with all its bits in one partition, to avoid the start-up
# cost of one proof per bit.
[collect bfy_noc_router]
join *

# The wide flit registers have no reset, and pdr had not closed their
# partition after nine minutes. k-induction of depth 1 is used instead,
# since it closes a partition of one register stage between matched nets.
[strategy kind]
use sby
engine smtbmc yices
depth 1
