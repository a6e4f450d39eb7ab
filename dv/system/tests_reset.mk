TESTS += sys_rst_host
sys_rst_host_DEPS := $(SYS_TB)
sys_rst_host_CMD := $(call sys_run,sys_rst_host,71)

TESTS += sys_rst_rank
sys_rst_rank_DEPS := $(SYS_TB)
sys_rst_rank_CMD := $(call sys_run,sys_rst_rank,72)

TESTS += sys_rst_both
sys_rst_both_DEPS := $(SYS_TB)
sys_rst_both_CMD := $(call sys_run,sys_rst_both,73)

TESTS += sys_teardown
sys_teardown_DEPS := $(SYS_TB)
sys_teardown_CMD := $(call sys_run,sys_teardown,74)

TESTS += sys_det_teardown
sys_det_teardown_DEPS := $(SYS_TB)
sys_det_teardown_CMD := $(call sys_run,sys_det_teardown,88)

TESTS += sys_mid_bag_switch
sys_mid_bag_switch_DEPS := $(SYS_TB)
sys_mid_bag_switch_CMD := $(call sys_run,sys_mid_bag_switch,75)

TESTS += sys_window_mid_row
sys_window_mid_row_DEPS := $(SYS_TB)
sys_window_mid_row_CMD := $(call sys_run,sys_window_mid_row,76)

TESTS += sys_rank_quota
sys_rank_quota_DEPS := $(SYS_TB)
sys_rank_quota_CMD := $(call sys_run,sys_rank_quota,77)

# Needs the build with every channel, like sys_all_channels, so it runs by name only.
TESTS_OUTSIDE_CI += sys_teardown_all
sys_teardown_all_DEPS := $(SYS_TB_ALL)
sys_teardown_all_CMD := $(call sys_all_run,sys_teardown_all,78)

# Both tenants deterministic, on the all-channel build, so it runs by name only.
TESTS_OUTSIDE_CI += sys_det_teardown_all
sys_det_teardown_all_DEPS := $(SYS_TB_ALL)
sys_det_teardown_all_CMD := $(call sys_all_run,sys_det_teardown_all,89)

# Teardowns stepped across the round trip of another tenant's one-chunk bags, each abort
# tenant taken with that tenant's chunk response when one comes within 48 cycles
TESTS += sys_teardown_cross
sys_teardown_cross_DEPS := $(SYS_TB)
sys_teardown_cross_CMD := $(call sys_run,sys_teardown_cross,96)

# Short rank reset pulses under streaming calls, with status polls every 1 to 3 cycles
TESTS += sys_rst_rank_tag
sys_rst_rank_tag_DEPS := $(SYS_TB)
sys_rst_rank_tag_CMD := $(call sys_run,sys_rst_rank_tag,97)
