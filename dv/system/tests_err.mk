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
sys_err_gen_wrap_CMD := $(call sys_run,sys_err_gen_wrap,85)

TESTS += sys_err_poison_splitting
sys_err_poison_splitting_DEPS := $(SYS_TB)
sys_err_poison_splitting_CMD := $(call sys_run,sys_err_poison_splitting,86)

TESTS += sys_err_r2
sys_err_r2_DEPS := $(SYS_TB)
sys_err_r2_CMD := $(call sys_run,sys_err_r2,87)

# Known issues, one reason each
# sys_err_gen_wrap: the merge hands out its 256 slots in turn, so at a merge quota of 1 no slot
#   generation wraps within the test's 25 bags and design review R9's case is not reached.
# sys_err_stale_reuse: for the same reason a freed merge slot is given out again only about 256
#   bags later, so no chunk of a timed-out bag reaches the host after its slot is reused.
KNOWN_FAIL += sys_err_gen_wrap sys_err_stale_reuse
