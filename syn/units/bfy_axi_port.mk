# One AXI port with its address mapper

export VERILOG_TOP_PARAMS = REQ_INDEX 0
export CORE_UTILIZATION = 45
