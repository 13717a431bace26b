# NoC inject unit of memory node 5, eight connections

export VERILOG_TOP_PARAMS = NODE_P 5 CONN_P 8 SUBS_P 2 RSUBS_P 3
export CORE_UTILIZATION = 40
