# Read data path

export CORE_UTILIZATION = 40
