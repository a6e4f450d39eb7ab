TESTS += sys_err_isolation
sys_err_isolation_DEPS := $(SYS_TB)
sys_err_isolation_CMD := $(call sys_run,sys_err_isolation,80)

TESTS += sys_err_ecc_single
sys_err_ecc_single_DEPS := $(SYS_TB)
sys_err_ecc_single_CMD := $(call sys_run,sys_err_ecc_single,81)

TESTS += sys_err_axi_read
sys_err_axi_read_DEPS := $(SYS_TB)
sys_err_axi_read_CMD := $(call sys_run,sys_err_axi_read,82)

TESTS += sys_err_axi_write
sys_err_axi_write_DEPS := $(SYS_TB)
sys_err_axi_write_CMD := $(call sys_run,sys_err_axi_write,83)

TESTS += sys_err_stale_reuse
sys_err_stale_reuse_DEPS := $(SYS_TB)
sys_err_stale_reuse_CMD := $(call sys_run,sys_err_stale_reuse,84)

TESTS += sys_err_gen_wrap
sys_err_gen_wrap_DEPS := $(SYS_TB)
sys_err_gen_wrap_CMD := $(call sys_run,sys_err_gen_wrap,85,$(SYS_LONG_TIMEOUT))

TESTS += sys_err_poison_splitting
sys_err_poison_splitting_DEPS := $(SYS_TB)
sys_err_poison_splitting_CMD := $(call sys_run,sys_err_poison_splitting,86)

TESTS += sys_err_r2
sys_err_r2_DEPS := $(SYS_TB)
sys_err_r2_CMD := $(call sys_run,sys_err_r2,87)

# Rank slots returned flagged, with response delays, reused only after abort slot and a status
TESTS += sys_err_flag_reuse
sys_err_flag_reuse_DEPS := $(SYS_TB)
sys_err_flag_reuse_CMD := $(call sys_run,sys_err_flag_reuse,98)
