SYS_TB_DIR := dv/system
SYS_TB := $(BUILD_DIR)/sim/cnmp_tb_system/Vcnmp_tb_system
SYS_TB_ALL := $(BUILD_DIR)/sim/cnmp_tb_system_all/Vcnmp_tb_system
SYS_TB_SRCS := dv/rank/cnmp_tb_pkg.sv dv/model/cnmp_model_pkg.sv $(SYS_TB_DIR)/cnmp_tb_regs_pkg.sv \
	$(abspath $(SYS_TB_DIR)/cnmp_tb_regs_dpi.c) dv/rank/cnmp_tb_dram_model.sv $(SYS_TB_DIR)/cnmp_tb_axi_mem.sv $(SYS_TB_DIR)/cnmp_tb_apb_bfm.sv $(SYS_TB_DIR)/cnmp_tb_db_bfm.sv \
	$(SYS_TB_DIR)/cnmp_tb_chan_ctl.sv $(SYS_TB_DIR)/cnmp_tb_system.sv
SYS_TB_DEPS := $(SYS_TB_SRCS) $(wildcard $(SYS_TB_DIR)/*.svh) $(MODEL_DPI)
SYS_SIM := -f $(COMMON_F) -f $(RAM_MODEL_F) -f $(HOST_F) -f $(RANK_F) -f $(CHK_F) -f $(HOST_CHK_F) -f $(RANK_CHK_F)
SYS_TB_ARGS := $(SYS_SIM) +incdir+$(SYS_TB_DIR) $(SYS_TB_SRCS) $(MODEL_DPI)

# The default build has one channel with both ranks, which keeps the CI build and runs short.
$(SYS_TB): $(sort $(HOST_SRCS) $(RANK_SRCS)) $(SYS_TB_DEPS)
	$(call verilate,cnmp_tb_system,$(SYS_TB_ARGS))

# Every channel with both ranks, for the all-channel runs only. Flattened, its 24 ranks and 12
# channel ports ran the build out of memory, so modules are kept apart and the C++ is compiled
# in smaller units.
$(SYS_TB_ALL): $(sort $(HOST_SRCS) $(RANK_SRCS)) $(SYS_TB_DEPS)
	$(call verilate,cnmp_tb_system,-GCHANNELS=12 -GSECOND_RANK=12\'hFFF -fno-inline --output-groups 12 \
		$(SYS_TB_ARGS),cnmp_tb_system_all)

# The all-channel tests run far slower than the others and set their own time limit. Run them
# with a TEST_TIMEOUT above it, for example make TEST_TIMEOUT=3600 test-sys_all_channels.
SYS_ALL_TIMEOUT ?= 3000
sys_all_run = timeout $(SYS_ALL_TIMEOUT) $(SYS_TB_ALL) +test=$(1) +seed=$(2) +verilator+rand+reset+2 \
	+verilator+seed+$(2) +verilator+quiet

# Every system test starts from random initial state on a fixed seed. The cycle watchdog of
# each test fires well inside the wall-clock limit.
sys_run = timeout $(or $(3),300) $(SYS_TB) +test=$(1) +seed=$(2) +verilator+rand+reset+2 \
	+verilator+seed+$(2) +verilator+quiet
# Tests that take over 200 CPU-seconds get the limit of sys_long_bag, so that a loaded machine
# does not stop them first.
SYS_LONG_TIMEOUT := 540

TESTS += sys_smoke
sys_smoke_DEPS := $(SYS_TB)
sys_smoke_CMD := $(call sys_run,sys_smoke,41)

TESTS += sys_example
sys_example_DEPS := $(SYS_TB)
sys_example_CMD := $(call sys_run,sys_example,42)

TESTS += sys_formats
sys_formats_DEPS := $(SYS_TB)
sys_formats_CMD := $(call sys_run,sys_formats,43)

TESTS += sys_empty_repeat
sys_empty_repeat_DEPS := $(SYS_TB)
sys_empty_repeat_CMD := $(call sys_run,sys_empty_repeat,44)

TESTS += sys_accuracy
sys_accuracy_DEPS := $(SYS_TB)
sys_accuracy_CMD := $(call sys_run,sys_accuracy,45)

TESTS += sys_tenants
sys_tenants_DEPS := $(SYS_TB)
sys_tenants_CMD := $(call sys_run,sys_tenants,46)

TESTS += sys_long_bag
sys_long_bag_DEPS := $(SYS_TB)
# About 125,000 cycles at 600 to 1,000 cycles per second, so it gets a longer limit and a
# budget of twice that, which fires first.
sys_long_bag_CMD := timeout 540 $(SYS_TB) +test=sys_long_bag +seed=47 +watchdog=250000 +verilator+rand+reset+2 \
	+verilator+seed+47 +verilator+quiet

TESTS += sys_bounds_abort
sys_bounds_abort_DEPS := $(SYS_TB)
sys_bounds_abort_CMD := $(call sys_run,sys_bounds_abort,48)

# The all-channel build alone takes longer than the whole CI budget, so this run is made by
# name only (make test-sys_all_channels).
TESTS_OUTSIDE_CI += sys_all_channels
sys_all_channels_DEPS := $(SYS_TB_ALL)
sys_all_channels_CMD := $(call sys_all_run,sys_all_channels,49)

# The host's design points of four index words and four chunks per cycle over all 12 channels,
# with the counts at the ports that show what bounds the rate.
TESTS_OUTSIDE_CI += sys_all_channels_rate
sys_all_channels_rate_DEPS := $(SYS_TB_ALL)
sys_all_channels_rate_CMD := $(call sys_all_run,sys_all_channels_rate,50)
