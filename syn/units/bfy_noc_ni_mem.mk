# Memory NI of channel 1

export VERILOG_TOP_PARAMS = CH_P 1
export CORE_UTILIZATION = 40
