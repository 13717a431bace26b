# APB bridge equivalence

# Model both clocks and both asynchronous resets as free inputs, because the
# bridge has a pclk and a clk half.
[gold]
read_slang --top bfy_apb_bridge gold/rtl/common/bfy_pkg.sv gold/rtl/common/bfy_sync.sv gold/rtl/common/bfy_reset_sync.sv gold/rtl/regs/bfy_apb_bridge.sv
prep -top bfy_apb_bridge
clk2fflogic

[gate]
read_slang --top bfy_apb_bridge gate/rtl/common/bfy_pkg.sv gate/rtl/common/bfy_sync.sv gate/rtl/common/bfy_reset_sync.sv gate/rtl/regs/bfy_apb_bridge.sv
prep -top bfy_apb_bridge
clk2fflogic

# Prove every net with all its bits in one partition, to avoid the start-up
# cost of one proof per bit.
[collect bfy_apb_bridge]
join *

[strategy pdr]
use sby
engine abc pdr
