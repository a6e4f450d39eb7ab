SYS_TB_DIR := dv/system
SYS_TB := $(BUILD_DIR)/sim/cnmp_tb_system/Vcnmp_tb_system
SYS_TB_SRCS := dv/rank/cnmp_tb_pkg.sv dv/model/cnmp_model_pkg.sv dv/rank/cnmp_tb_dram_model.sv \
	$(SYS_TB_DIR)/cnmp_tb_axi_mem.sv $(SYS_TB_DIR)/cnmp_tb_apb_bfm.sv $(SYS_TB_DIR)/cnmp_tb_db_bfm.sv \
	$(SYS_TB_DIR)/cnmp_tb_chan_ctl.sv $(SYS_TB_DIR)/cnmp_tb_system.sv
SYS_TB_DEPS := $(SYS_TB_SRCS) $(SYS_TB_DIR)/cnmp_tb_system_tests.svh dv/model/cnmp_model_dpi.c
SYS_SIM := -f $(COMMON_F) -f $(RAM_MODEL_F) -f $(HOST_F) -f $(RANK_F) -f $(CHK_F) -f $(HOST_CHK_F) -f $(RANK_CHK_F)

# The model's DPI file does the FP32 arithmetic, so no multiply and add may be fused in it.
$(SYS_TB): $(sort $(HOST_SRCS) $(RANK_SRCS)) $(SYS_TB_DEPS)
	$(call verilate,cnmp_tb_system,$(SYS_SIM) +incdir+$(SYS_TB_DIR) $(SYS_TB_SRCS) \
		dv/model/cnmp_model_dpi.c -CFLAGS "-O2 -ffp-contract=off")

# Every system test starts from random initial state on a fixed seed.
sys_run = timeout 300 $(SYS_TB) +test=$(1) +seed=$(2) +verilator+rand+reset+2 +verilator+seed+$(2) +verilator+quiet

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

# Known issue: the testbench stalls in the reference model's prediction of the first
# descriptor, before the doorbell reaches the design, so no system test has run to its
# checks yet. A system test that has not finished in 300 s is killed and counted as failed.
KNOWN_FAIL += sys_smoke sys_example sys_formats sys_empty_repeat
