# NoC eject unit of memory node 5

export VERILOG_TOP_PARAMS = NODE_P 5
export CORE_UTILIZATION = 40
