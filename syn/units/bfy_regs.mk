# Register file

export CORE_UTILIZATION = 40
