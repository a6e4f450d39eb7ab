TESTS += sys_det_r1
sys_det_r1_DEPS := $(SYS_TB)
sys_det_r1_CMD := $(call sys_run,sys_det_r1,61)

TESTS += sys_det_long_spread
sys_det_long_spread_DEPS := $(SYS_TB)
sys_det_long_spread_CMD := $(call sys_run,sys_det_long_spread,62,$(SYS_LONG_TIMEOUT))

TESTS += sys_det_one_tenant_2000
sys_det_one_tenant_2000_DEPS := $(SYS_TB)
sys_det_one_tenant_2000_CMD := $(call sys_run,sys_det_one_tenant_2000,63)

TESTS += sys_det_repeat_empty
sys_det_repeat_empty_DEPS := $(SYS_TB)
sys_det_repeat_empty_CMD := $(call sys_run,sys_det_repeat_empty,64)

TESTS += sys_det_ecc_last
sys_det_ecc_last_DEPS := $(SYS_TB)
sys_det_ecc_last_CMD := $(call sys_run,sys_det_ecc_last,65)

TESTS += sys_det_ecc_first_split
sys_det_ecc_first_split_DEPS := $(SYS_TB)
sys_det_ecc_first_split_CMD := $(call sys_run,sys_det_ecc_first_split,66)

TESTS += sys_det_slow_reader
sys_det_slow_reader_DEPS := $(SYS_TB)
sys_det_slow_reader_CMD := $(call sys_run,sys_det_slow_reader,67)

TESTS += sys_det_random
sys_det_random_DEPS := $(SYS_TB)
sys_det_random_CMD := $(call sys_run,sys_det_random,69)

TESTS += sys_det_out_of_order
sys_det_out_of_order_DEPS := $(SYS_TB)
sys_det_out_of_order_CMD := $(call sys_run,sys_det_out_of_order,70)

TESTS += sys_det_rank_speed
sys_det_rank_speed_DEPS := $(SYS_TB)
sys_det_rank_speed_CMD := $(call sys_run,sys_det_rank_speed,79)

# About 8,700 indices at 24 cycles each or more (sys_det_long_spread), so it gets a longer
# limit and a budget of 400,000 cycles, which fires first at 800 cycles per second.
TESTS += sys_det_rate
sys_det_rate_DEPS := $(SYS_TB)
sys_det_rate_CMD := timeout 560 $(SYS_TB) +test=sys_det_rate +seed=71 +watchdog=400000 +verilator+rand+reset+2 \
	+verilator+seed+71 +verilator+quiet

# Needs the build with every channel, so it runs by name only (make test-sys_det_formats_all).
TESTS_OUTSIDE_CI += sys_det_formats_all
sys_det_formats_all_DEPS := $(SYS_TB_ALL)
sys_det_formats_all_CMD := $(call sys_all_run,sys_det_formats_all,68)

# At 24 cycles per index or more (sys_det_long_spread) this call needs over 200,000 cycles,
# near the 3,000 s of the other all-channel tests at 80 cycles per second. It gets 6,000 s and
# a budget of 450,000 cycles, which fires first. Run it with make TEST_TIMEOUT=6600.
TESTS_OUTSIDE_CI += sys_det_rate_all
sys_det_rate_all_DEPS := $(SYS_TB_ALL)
sys_det_rate_all_CMD := timeout 6000 $(SYS_TB_ALL) +test=sys_det_rate_all +seed=72 +watchdog=450000 \
	+verilator+rand+reset+2 +verilator+seed+72 +verilator+quiet
