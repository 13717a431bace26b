# Write data path

export CORE_UTILIZATION = 40
