# Scheduler at eight requestors

export VERILOG_TOP_PARAMS = NUM_REQ_P 8
export CORE_UTILIZATION = 40
