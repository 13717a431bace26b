# Inject unit equivalence

[gold]
read_slang --top bfy_noc_inject gold/rtl/noc/bfy_noc_pkg.sv gold/rtl/noc/bfy_noc_inject.sv
prep -top bfy_noc_inject
memory_map

[gate]
read_slang --top bfy_noc_inject gate/rtl/noc/bfy_noc_pkg.sv gate/rtl/noc/bfy_noc_inject.sv
prep -top bfy_noc_inject
memory_map

# Prove every net with all its bits in one partition, to avoid the start-up
# cost of one proof per bit.
[collect bfy_noc_inject]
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
