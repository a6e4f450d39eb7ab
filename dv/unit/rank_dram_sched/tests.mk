RANK_DS_TB_DIR := dv/unit/rank_dram_sched
RANK_DS_TB := $(BUILD_DIR)/sim/cnmp_rank_dram_sched_tb/Vcnmp_rank_dram_sched_tb
RANK_DS_SRCS := rtl/common/cnmp_pkg.sv rtl/common/cnmp_prio_enc.sv \
	rtl/rank/cnmp_rank_ds_oldest.sv rtl/rank/cnmp_rank_ds_bank_timer.sv \
	rtl/rank/cnmp_rank_dram_sched.sv rtl/rank/cnmp_rank_window.sv \
	rtl/rank/chk/cnmp_rank_dram_sched_chk.sv rtl/rank/chk/cnmp_rank_window_chk.sv \
	$(RANK_DS_TB_DIR)/cnmp_rank_dram_sched_tb.sv
rank_ds_run = $(RANK_DS_TB) +verilator+rand+reset+2 +verilator+seed+$(1) $(2)

# The bind file also names the address generator, whose checker is compiled here unused.
$(RANK_DS_TB): $(RANK_DS_SRCS) rtl/rank/cnmp_rank_addr_gen.sv rtl/rank/chk/cnmp_rank_addr_gen_chk.sv \
		rtl/rank/chk/cnmp_rank_mem_bind.sv
	$(call verilate,cnmp_rank_dram_sched_tb,$(RANK_DS_SRCS) rtl/rank/cnmp_rank_addr_gen.sv \
		rtl/rank/chk/cnmp_rank_addr_gen_chk.sv rtl/rank/chk/cnmp_rank_mem_bind.sv)

# Bus busy on random 256-byte BF16 rows over 16 tables, window open for 200,000 cycles
TESTS += rank_dram_sched_perf
rank_dram_sched_perf_DEPS := $(RANK_DS_TB)
rank_dram_sched_perf_CMD := $(call rank_ds_run,1,+test=perf +cycles=200000)

# Windows closing and reopening under random-row traffic, default timing, and a reset
# under traffic
TESTS += rank_dram_sched_window
rank_dram_sched_window_DEPS := $(RANK_DS_TB)
rank_dram_sched_window_CMD := $(call rank_ds_run,2,+test=window +cycles=100000) && \
	$(call rank_ds_run,3,+test=window +cycles=100000) && \
	$(call rank_ds_run,8,+test=window +cycles=50000 +reset_at=20011)

# One slot aborted throughout, so its requests leave the queues by discard, in closed
# windows too
TESTS += rank_dram_sched_abort
rank_dram_sched_abort_DEPS := $(RANK_DS_TB)
rank_dram_sched_abort_CMD := $(call rank_ds_run,9,+test=window +cycles=50000 +abort_slot=5)

# Conflicting rows on few banks, default and random timing sets
TESTS += rank_dram_sched_hot
rank_dram_sched_hot_DEPS := $(RANK_DS_TB)
rank_dram_sched_hot_CMD := $(call rank_ds_run,4,+test=hot +cycles=50000) && \
	$(call rank_ds_run,5,+test=hot +cycles=50000 +random_timing=1) && \
	$(call rank_ds_run,6,+test=hot +cycles=50000 +random_timing=1 +hot_banks=8 +hot_rows=2) && \
	$(call rank_ds_run,7,+test=window +cycles=50000 +random_timing=1)
