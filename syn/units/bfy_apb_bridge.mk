# APB bridge

export CORE_UTILIZATION = 40
