# NoC register file

export CORE_UTILIZATION = 40
