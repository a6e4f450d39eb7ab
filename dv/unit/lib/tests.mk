LIB_TB := dv/unit/lib
LIB_SEEDS := 1 7
lib_run = $(foreach s,$(LIB_SEEDS),$(1) +verilator+seed+$(s) +verilator+rand+reset+2 $(2) &&) true

# FIFOS
TESTS += lib_fifo
lib_fifo_DEPS := $(BUILD_DIR)/sim/tb_fifo/Vtb_fifo
lib_fifo_CMD := $(call lib_run,$(BUILD_DIR)/sim/tb_fifo/Vtb_fifo)

$(BUILD_DIR)/sim/tb_fifo/Vtb_fifo: $(LIB_SRCS) $(LIB_TB)/tb_fifo_harness.sv $(LIB_TB)/tb_fifo.sv
	$(call verilate,tb_fifo,$(LIB_SIM) $(LIB_TB)/tb_fifo_harness.sv $(LIB_TB)/tb_fifo.sv)

# ARBITERS
TESTS += lib_arb
lib_arb_DEPS := $(BUILD_DIR)/sim/tb_arb/Vtb_arb
lib_arb_CMD := $(call lib_run,$(BUILD_DIR)/sim/tb_arb/Vtb_arb)

$(BUILD_DIR)/sim/tb_arb/Vtb_arb: $(LIB_SRCS) $(LIB_TB)/tb_arb_harness.sv $(LIB_TB)/tb_arb.sv
	$(call verilate,tb_arb,$(LIB_SIM) $(LIB_TB)/tb_arb_harness.sv $(LIB_TB)/tb_arb.sv)

TESTS += lib_prio_enc
lib_prio_enc_DEPS := $(BUILD_DIR)/sim/tb_prio_enc/Vtb_prio_enc
lib_prio_enc_CMD := $(call lib_run,$(BUILD_DIR)/sim/tb_prio_enc/Vtb_prio_enc)

$(BUILD_DIR)/sim/tb_prio_enc/Vtb_prio_enc: $(LIB_SRCS) $(LIB_TB)/tb_prio_enc.sv
	$(call verilate,tb_prio_enc,$(LIB_SIM) $(LIB_TB)/tb_prio_enc.sv)

# RAM WRAPPERS
# The same testbench runs on the behavioral RAMs and on the ASAP7 tiling, and both
# read-data traces must match. The ASAP7 run ends with the macros placed for each size.
LIB_RAM_TB := $(LIB_TB)/tb_ram_harness.sv $(LIB_TB)/tb_ram.sv
LIB_RAM_TRACES := $(BUILD_DIR)/results/lib_ram
lib_ram_run = mkdir -p $(LIB_RAM_TRACES)/$(2) && rm -f $(LIB_RAM_TRACES)/$(2)/*.trace && \
	$(1) +verilator+seed+1 +verilator+rand+reset+2 +seed=$(3) +trace_dir=$(LIB_RAM_TRACES)/$(2)

TESTS += lib_ram
lib_ram_DEPS := $(BUILD_DIR)/sim/tb_ram/Vtb_ram $(BUILD_DIR)/sim/tb_ram_asap7/Vtb_ram_asap7
lib_ram_CMD := $(call lib_ram_run,$(BUILD_DIR)/sim/tb_ram/Vtb_ram,model,1) && \
	$(call lib_ram_run,$(BUILD_DIR)/sim/tb_ram_asap7/Vtb_ram_asap7,asap7,1) && \
	test $$(cat $(LIB_RAM_TRACES)/model/*.trace | wc -l) -gt 10000 && \
	diff -r -q $(LIB_RAM_TRACES)/model $(LIB_RAM_TRACES)/asap7 && echo "read-data traces match"

$(BUILD_DIR)/sim/tb_ram/Vtb_ram: $(LIB_SRCS) $(LIB_RAM_TB)
	$(call verilate,tb_ram,$(LIB_SIM) $(LIB_RAM_TB))

LIB_RAM_ASAP7_TB := $(LIB_TB)/tb_ram_tiling_pkg.sv $(LIB_TB)/tb_ram_shape_report.sv \
	$(LIB_TB)/tb_ram_macro_report.sv $(LIB_TB)/tb_ram_asap7.sv

$(BUILD_DIR)/sim/tb_ram_asap7/Vtb_ram_asap7: $(call flist,$(COMMON_F)) $(COMMON_CHK_SRCS) $(RAM_ASAP7_SRCS) \
		$(LIB_RAM_TB) $(LIB_RAM_ASAP7_TB)
	$(call verilate,tb_ram_asap7,-f $(COMMON_F) -f $(RAM_ASAP7_F) -f $(RAM_ASAP7_MODELS_F) \
		$(COMMON_CHK_SRCS) $(LIB_RAM_TB) $(LIB_RAM_ASAP7_TB))
