# Seven 64x64 register-file macros
export CORE_UTILIZATION = 35
