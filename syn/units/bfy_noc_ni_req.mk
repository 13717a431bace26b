# Requestor NI of requestor 1

export VERILOG_TOP_PARAMS = REQ_P 1
export CORE_UTILIZATION = 40
