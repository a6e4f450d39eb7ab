HOST_DF_TB := dv/unit/host_desc_fetch
HOST_DF_BIN := $(BUILD_DIR)/sim/tb_host_desc_fetch/Vtb_host_desc_fetch
HOST_DF_RTL := rtl/host/cnmp_host_df_pkg.sv rtl/host/cnmp_host_df_rings.sv \
	rtl/host/cnmp_host_df_axi.sv rtl/host/cnmp_host_df_pf.sv rtl/host/cnmp_host_df_items.sv \
	rtl/host/cnmp_host_desc_fetch.sv
HOST_DF_CHK := $(filter rtl/common/%,$(CHK_SRCS)) rtl/host/chk/cnmp_host_desc_fetch_chk.sv \
	rtl/host/chk/cnmp_host_df_rings_chk.sv \
	rtl/host/chk/cnmp_host_regs_chk.sv rtl/host/chk/cnmp_host_df_bind.sv
HOST_DF_SCENARIOS := basic random errors offsets_error offsets_split teardown reset rate
host_df_run = $(foreach s,$(2),$(HOST_DF_BIN) +scenario=$(1) +verilator+seed+$(s) \
	+verilator+rand+reset+2 &&) true

# The descriptor fetch alone, with the common checkers and its own.
$(HOST_DF_BIN): $(COMMON_SRCS) $(HOST_DF_RTL) $(HOST_DF_CHK) $(HOST_DF_TB)/tb_df_axi_mem.sv \
		$(HOST_DF_TB)/tb_host_desc_fetch.sv
	$(call verilate,tb_host_desc_fetch,-f $(COMMON_F) -f $(RAM_MODEL_F) $(HOST_DF_RTL) \
		$(HOST_DF_CHK) $(HOST_DF_TB)/tb_df_axi_mem.sv $(HOST_DF_TB)/tb_host_desc_fetch.sv)

define host_df_test
TESTS += host_desc_fetch_$(1)
host_desc_fetch_$(1)_DEPS := $(HOST_DF_BIN)
host_desc_fetch_$(1)_CMD := $(call host_df_run,$(1),1 7)
endef
$(foreach s,$(HOST_DF_SCENARIOS),$(eval $(call host_df_test,$(s))))

# The host registers alone, with their checker. The C file reports the register header, so
# that the header test compares it with the register package.
HOST_REGS_BIN := $(BUILD_DIR)/sim/tb_host_regs/Vtb_host_regs
HOST_REGS_RTL := rtl/host/cnmp_host_regs_pkg.sv rtl/host/cnmp_host_regs_db.sv \
	rtl/host/cnmp_host_regs_log.sv rtl/host/cnmp_host_regs.sv
HOST_REGS_CHK := rtl/host/chk/cnmp_host_regs_chk.sv
HOST_REGS_TESTS := directed errlog irq rank_access header doorbell_bursts

$(HOST_REGS_BIN): $(COMMON_SRCS) $(HOST_REGS_RTL) $(HOST_REGS_CHK) $(HOST_DF_TB)/tb_host_regs.sv \
		$(HOST_DF_TB)/tb_host_regs_hdr.c include/cnmp_regs.h
	$(call verilate,tb_host_regs,-f $(COMMON_F) $(HOST_REGS_RTL) $(HOST_REGS_CHK) \
		rtl/host/chk/cnmp_host_df_bind.sv $(HOST_DF_TB)/tb_host_regs.sv \
		$(abspath $(HOST_DF_TB)/tb_host_regs_hdr.c) -CFLAGS -I$(abspath include))

define host_regs_test
TESTS += host_regs_$(1)
host_regs_$(1)_DEPS := $(HOST_REGS_BIN)
host_regs_$(1)_CMD := $(foreach s,1 7,$(HOST_REGS_BIN) +test=$(1) +header=include/cnmp_regs.h \
	+verilator+seed+$(s) +verilator+rand+reset+2 &&) true
endef
$(foreach t,$(HOST_REGS_TESTS),$(eval $(call host_regs_test,$(t))))
