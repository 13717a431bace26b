# NoC router at a centre node, every port in use

export VERILOG_TOP_PARAMS = X_P 1 Y_P 1
export CORE_UTILIZATION = 40
