# No macros
export CORE_UTILIZATION = 40
