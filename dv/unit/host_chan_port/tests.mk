HOST_CHAN_TB := dv/unit/host_chan_port
HOST_CHAN_BIN := $(BUILD_DIR)/sim/tb_host_chan_port/Vtb_host_chan_port
HOST_CHAN_RTL := rtl/host/cnmp_host_cp_pkg.sv rtl/host/cnmp_host_cp_pack.sv \
	rtl/host/cnmp_host_cp_slots.sv rtl/host/cnmp_host_cp_poll.sv rtl/host/cnmp_host_cp_read.sv \
	rtl/host/cnmp_host_cp_queue.sv rtl/host/cnmp_host_cp_issue.sv rtl/host/cnmp_host_cp_report.sv \
	rtl/host/cnmp_host_chan_port.sv
HOST_CHAN_CHK := rtl/host/chk/cnmp_host_chan_port_chk.sv rtl/host/chk/cnmp_host_cp_bind.sv
HOST_CHAN_TB_SRCS := $(HOST_CHAN_TB)/tb_cp_pkg.sv $(HOST_CHAN_TB)/tb_cp_dram.sv \
	$(HOST_CHAN_TB)/tb_cp_ctl.sv $(HOST_CHAN_TB)/tb_host_chan_port.sv
HOST_CHAN_SCENARIOS := basic backpressure one_rank timeout abort host_reset rank_reset teardown \
	det det_backpressure det_merge det_merge_backpressure det_end_wait rank_reset_traffic \
	host_reset_traffic rank_reset_read teardown_other abort_flagged rank_reset_load \
	abort_flagged_poll det_flagged_pop abort_restart
host_chan_run = $(foreach s,$(2),$(HOST_CHAN_BIN) +scenario=$(1) +verilator+seed+$(s) \
	+verilator+rand+reset+2 &&) true

# The port against two real rank engines, with the common and port checkers. The rank sources
# come from the rank list without its checkers, which run in the rank tests, and only the common
# checkers of rtl/chk.f are taken because the other host checkers need the rest of the host.
$(HOST_CHAN_BIN): $(RANK_SRCS) $(HOST_CHAN_RTL) $(HOST_CHAN_CHK) $(HOST_CHAN_TB_SRCS)
	$(call verilate,tb_host_chan_port,$(LIB_SIM) -f $(RANK_F) \
		$(HOST_CHAN_RTL) $(HOST_CHAN_CHK) $(HOST_CHAN_TB_SRCS))

define host_chan_test
TESTS += host_chan_$(1)
host_chan_$(1)_DEPS := $(HOST_CHAN_BIN)
host_chan_$(1)_CMD := $(call host_chan_run,$(1),1 2)
endef
$(foreach s,$(HOST_CHAN_SCENARIOS),$(eval $(call host_chan_test,$(s))))

