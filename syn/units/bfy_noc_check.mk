# NoC schedule checker

export CORE_UTILIZATION = 40
