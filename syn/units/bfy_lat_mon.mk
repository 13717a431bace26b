# Latency monitor

export CORE_UTILIZATION = 40
