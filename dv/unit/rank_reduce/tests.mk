RANK_REDUCE_TB := dv/unit/rank_reduce
RANK_REDUCE_BIN := $(BUILD_DIR)/sim/tb_rank_reduce/Vtb_rank_reduce
RANK_REDUCE_RTL := rtl/rank/cnmp_rank_rd_pkg.sv rtl/rank/cnmp_rank_rd_step.sv \
	rtl/rank/cnmp_rank_rd_slots.sv rtl/rank/cnmp_rank_unpack.sv rtl/rank/cnmp_rank_rd_lane.sv \
	rtl/rank/cnmp_rank_acc.sv \
	rtl/rank/cnmp_rank_reduce.sv
RANK_REDUCE_CHK := $(filter rtl/common/%,$(CHK_SRCS)) rtl/rank/chk/cnmp_rank_reduce_chk.sv \
	rtl/rank/chk/cnmp_rank_dp_bind.sv
RANK_REDUCE_SRCS := $(COMMON_SRCS) $(RANK_REDUCE_RTL) $(RANK_REDUCE_CHK) \
	$(RANK_REDUCE_TB)/tb_rank_reduce.sv $(RANK_REDUCE_TB)/rank_reduce_model.c
rank_reduce_run = $(foreach s,$(2),$(RANK_REDUCE_BIN) +test=$(1) +verilator+seed+$(s) \
	+verilator+rand+reset+2 &&) true

# The reduction alone, with the common checkers and its own. The C model does one FP32
# operation per call, and contraction stays off so that none is ever fused.
$(RANK_REDUCE_BIN): $(RANK_REDUCE_SRCS)
	$(call verilate,tb_rank_reduce,-f $(COMMON_F) -f $(RAM_MODEL_F) $(RANK_REDUCE_RTL) \
		$(RANK_REDUCE_CHK) $(RANK_REDUCE_TB)/tb_rank_reduce.sv $(RANK_REDUCE_TB)/rank_reduce_model.c \
		-CFLAGS "-ffp-contract=off")

TESTS += rank_reduce_random
rank_reduce_random_DEPS := $(RANK_REDUCE_BIN)
rank_reduce_random_CMD := $(call rank_reduce_run,random,1 2 3)

TESTS += rank_reduce_hazard
rank_reduce_hazard_DEPS := $(RANK_REDUCE_BIN)
rank_reduce_hazard_CMD := $(call rank_reduce_run,hazard,1 2)

TESTS += rank_reduce_det
rank_reduce_det_DEPS := $(RANK_REDUCE_BIN)
rank_reduce_det_CMD := $(call rank_reduce_run,det,1 2)

TESTS += rank_reduce_rate
rank_reduce_rate_DEPS := $(RANK_REDUCE_BIN)
rank_reduce_rate_CMD := $(call rank_reduce_run,rate,1)

# Every run prints its figures, so one that misses the rate does not stop the others.
TESTS += rank_reduce_skew
rank_reduce_skew_DEPS := $(RANK_REDUCE_BIN)
rank_reduce_skew_CMD := status=0; $(foreach f,bf16 fp32,$(foreach o,70 100,$(RANK_REDUCE_BIN) \
	+test=skew +format=$(f) +offer=$(o) +verilator+seed+1 +verilator+rand+reset+2 || status=1;)) \
	exit $$status
# rank_reduce_skew: every read-modify-write of a round goes to one accumulator bank, whose
#   write-backs drain only in the cycles it is not read, so the reduction takes 0.642 bursts
#   per cycle against the 0.70 offered.
KNOWN_FAIL += rank_reduce_skew

# READ RETURN
RANK_RR_BIN := $(BUILD_DIR)/sim/tb_rank_read_return/Vtb_rank_read_return
RANK_RR_RTL := rtl/rank/cnmp_rank_rr_ecc.sv rtl/rank/cnmp_rank_rr_release.sv \
	rtl/rank/cnmp_rank_read_return.sv
RANK_RR_CHK := $(filter rtl/common/%,$(CHK_SRCS)) rtl/rank/chk/cnmp_rank_read_return_chk.sv \
	rtl/rank/chk/cnmp_rank_dp_bind.sv
rank_rr_run = $(RANK_RR_BIN) +verilator+seed+$(1) +verilator+rand+reset+2 $(2)

$(RANK_RR_BIN): $(COMMON_SRCS) $(RANK_RR_RTL) $(RANK_RR_CHK) $(RANK_REDUCE_TB)/tb_rank_read_return.sv \
		$(RANK_REDUCE_TB)/rank_reduce_model.c
	$(call verilate,tb_rank_read_return,-f $(COMMON_F) -f $(RAM_MODEL_F) $(RANK_RR_RTL) \
		$(RANK_RR_CHK) $(RANK_REDUCE_TB)/tb_rank_read_return.sv $(RANK_REDUCE_TB)/rank_reduce_model.c \
		-CFLAGS "-ffp-contract=off")

# Random traffic, then both subchannels at full rate with latency 40, then a slow consumer
# that fills the return buffer.
TESTS += rank_read_return
rank_read_return_DEPS := $(RANK_RR_BIN)
rank_read_return_CMD := $(call rank_rr_run,1,+latency=12) && \
	$(call rank_rr_run,2,+latency=40 +alloc=100 +issue=100 +ready=100) && \
	$(call rank_rr_run,3,+latency=30 +alloc=100 +issue=100 +ready=20)
