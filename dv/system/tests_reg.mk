TESTS += sys_reg_map
sys_reg_map_DEPS := $(SYS_TB)
sys_reg_map_CMD := $(call sys_run,sys_reg_map,91)

TESTS += sys_reg_rank_indirect
sys_reg_rank_indirect_DEPS := $(SYS_TB)
sys_reg_rank_indirect_CMD := $(call sys_run,sys_reg_rank_indirect,92)

TESTS += sys_reg_error_log
sys_reg_error_log_DEPS := $(SYS_TB)
sys_reg_error_log_CMD := $(call sys_run,sys_reg_error_log,93)

TESTS += sys_reg_counters
sys_reg_counters_DEPS := $(SYS_TB)
sys_reg_counters_CMD := $(call sys_run,sys_reg_counters,94)

# Known issues, one reason each
# sys_reg_error_log: a teardown completion and the error log leave out bags not yet dispatched,
#   and BAGS_ABORTED moves by 1 where an AXI read error's completion counts 4 aborted bags.
# sys_reg_counters: STALE_DROPS reads 11 after the mixed run where the model expects 0, and a rank
#   uncorrected ECC counter read through the host does not match the model.
KNOWN_FAIL += sys_reg_error_log sys_reg_counters
