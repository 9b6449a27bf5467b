# Payload register files of both issue-queue sides
export CORE_UTILIZATION = 40
