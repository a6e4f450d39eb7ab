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


# WRAP bursts of every length and start offset to the doorbell pages
TESTS += sys_reg_db_wrap
sys_reg_db_wrap_DEPS := $(SYS_TB)
sys_reg_db_wrap_CMD := $(call sys_run,sys_reg_db_wrap,99)
