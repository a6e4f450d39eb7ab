RANK_TB_DIR := dv/rank
RANK_TB := $(BUILD_DIR)/sim/cnmp_tb_rank/Vcnmp_tb_rank
RANK_TB_SRCS := $(RANK_TB_DIR)/cnmp_tb_pkg.sv dv/model/cnmp_model_pkg.sv $(RANK_TB_DIR)/cnmp_tb_rank_pkg.sv \
	$(RANK_TB_DIR)/cnmp_tb_dram_model.sv $(RANK_TB_DIR)/cnmp_tb_ctl_model.sv \
	$(RANK_TB_DIR)/cnmp_tb_rank_monitor.sv $(RANK_TB_DIR)/chk/cnmp_tb_rank_port_chk.sv \
	$(RANK_TB_DIR)/chk/cnmp_tb_rank_window_chk.sv $(RANK_TB_DIR)/chk/cnmp_tb_rank_read_chk.sv \
	$(RANK_TB_DIR)/chk/cnmp_tb_rank_bind.sv $(RANK_TB_DIR)/cnmp_tb_rank.sv
RANK_TB_DEPS := $(RANK_TB_SRCS) $(RANK_TB_DIR)/cnmp_tb_rank_tests.svh $(RANK_TB_DIR)/cnmp_tb_rank_pick_tests.svh \
	dv/model/cnmp_model_dpi.c

$(RANK_TB): $(RANK_SRCS) $(RANK_TB_DEPS) $(MODEL_DPI)
	$(call verilate,cnmp_tb_rank,$(RANK_SIM) +incdir+$(RANK_TB_DIR) $(RANK_TB_SRCS) $(MODEL_DPI))

# Every rank test starts from random initial state on a fixed seed.
rank_run = $(RANK_TB) +test=$(1) +seed=$(2) +verilator+rand+reset+2 +verilator+seed+$(2) +verilator+quiet $(3)

# FUNCTIONAL
TESTS += rank_smoke
rank_smoke_DEPS := $(RANK_TB)
rank_smoke_CMD := $(call rank_run,rank_smoke,11)

TESTS += rank_one_bag
rank_one_bag_DEPS := $(RANK_TB)
rank_one_bag_CMD := $(call rank_run,rank_one_bag,12)

TESTS += rank_formats
rank_formats_DEPS := $(RANK_TB)
rank_formats_CMD := $(call rank_run,rank_formats,13)

TESTS += rank_row_sizes
rank_row_sizes_DEPS := $(RANK_TB)
rank_row_sizes_CMD := $(call rank_run,rank_row_sizes,14)

TESTS += rank_page_cross
rank_page_cross_DEPS := $(RANK_TB)
rank_page_cross_CMD := $(call rank_run,rank_page_cross,15)

TESTS += rank_one_row_bags
rank_one_row_bags_DEPS := $(RANK_TB)
rank_one_row_bags_CMD := $(call rank_run,rank_one_row_bags,16)

TESTS += rank_bags32
rank_bags32_DEPS := $(RANK_TB)
rank_bags32_CMD := $(call rank_run,rank_bags32,17)

TESTS += rank_repeat_index
rank_repeat_index_DEPS := $(RANK_TB)
rank_repeat_index_CMD := $(call rank_run,rank_repeat_index,18)

TESTS += rank_empty_bags
rank_empty_bags_DEPS := $(RANK_TB)
rank_empty_bags_CMD := $(call rank_run,rank_empty_bags,19)

TESTS += rank_tenants16
rank_tenants16_DEPS := $(RANK_TB)
rank_tenants16_CMD := $(call rank_run,rank_tenants16,20)

TESTS += rank_ecc_single
rank_ecc_single_DEPS := $(RANK_TB)
rank_ecc_single_CMD := $(call rank_run,rank_ecc_single,21)

TESTS += rank_ecc_double
rank_ecc_double_DEPS := $(RANK_TB)
rank_ecc_double_CMD := $(call rank_run,rank_ecc_double,22)

TESTS += rank_bounds
rank_bounds_DEPS := $(RANK_TB)
rank_bounds_CMD := $(call rank_run,rank_bounds,23)

TESTS += rank_reset
rank_reset_DEPS := $(RANK_TB)
rank_reset_CMD := $(call rank_run,rank_reset,24)

TESTS += rank_abort
rank_abort_DEPS := $(RANK_TB)
rank_abort_CMD := $(call rank_run,rank_abort,25)

TESTS += rank_errors
rank_errors_DEPS := $(RANK_TB)
rank_errors_CMD := $(call rank_run,rank_errors,26)

TESTS += rank_invalid_table
rank_invalid_table_DEPS := $(RANK_TB)
rank_invalid_table_CMD := $(call rank_run,rank_invalid_table,48)

# Sixteen tenants of mixed row shapes whose bags often end with an end-only packet, window open
TESTS += rank_end_packets
rank_end_packets_DEPS := $(RANK_TB)
rank_end_packets_CMD := $(call rank_run,rank_probe,3,+tenants=16 +mixed=1 +bags=10 +len_min=1 +len_max=12 \
	+det=2 +weighted=2 +split=2 +trailing=2 +watchdog=40000)

# Seeds 2, 3 and 4 also give a random timing set, special values and plain rows.
TESTS += rank_random_2 rank_random_3 rank_random_4
rank_random_2_DEPS := $(RANK_TB)
rank_random_2_CMD := $(call rank_run,rank_random,2)
rank_random_3_DEPS := $(RANK_TB)
rank_random_3_CMD := $(call rank_run,rank_random,3)
rank_random_4_DEPS := $(RANK_TB)
rank_random_4_CMD := $(call rank_run,rank_random,4)

# Every bag deterministic on seeds 5 to 7, and half of them on seeds 8 to 10
TESTS += rank_det_random_5 rank_det_random_6 rank_det_random_7
rank_det_random_5_DEPS := $(RANK_TB)
rank_det_random_5_CMD := $(call rank_run,rank_random,5,+det_pct=100)
rank_det_random_6_DEPS := $(RANK_TB)
rank_det_random_6_CMD := $(call rank_run,rank_random,6,+det_pct=100)
rank_det_random_7_DEPS := $(RANK_TB)
rank_det_random_7_CMD := $(call rank_run,rank_random,7,+det_pct=100)

TESTS += rank_mixed_8 rank_mixed_9 rank_mixed_10
rank_mixed_8_DEPS := $(RANK_TB)
rank_mixed_8_CMD := $(call rank_run,rank_random,8,+det_pct=50)
rank_mixed_9_DEPS := $(RANK_TB)
rank_mixed_9_CMD := $(call rank_run,rank_random,9,+det_pct=50)
rank_mixed_10_DEPS := $(RANK_TB)
rank_mixed_10_CMD := $(call rank_run,rank_random,10,+det_pct=50)

TESTS += rank_one_row_full_queue
rank_one_row_full_queue_DEPS := $(RANK_TB)
rank_one_row_full_queue_CMD := $(call rank_run,rank_one_row_full_queue,39)

# Corner case of the requirements
TESTS += rank_window_mid_row
rank_window_mid_row_DEPS := $(RANK_TB)
rank_window_mid_row_CMD := $(call rank_run,rank_window_mid_row,40)

# Packets before link start, and the register map
TESTS += rank_link_tag rank_registers
rank_link_tag_DEPS := $(RANK_TB)
rank_link_tag_CMD := $(call rank_run,rank_link_tag,45)
rank_registers_DEPS := $(RANK_TB)
rank_registers_CMD := $(call rank_run,rank_registers,46)

# TARGETS
TESTS += rank_window
rank_window_DEPS := $(RANK_TB)
rank_window_CMD := $(call rank_run,rank_window,31)

TESTS += rank_window_close
rank_window_close_DEPS := $(RANK_TB)
rank_window_close_CMD := $(call rank_run,rank_window_close,38)

TESTS += rank_window_handover
rank_window_handover_DEPS := $(RANK_TB)
rank_window_handover_CMD := $(call rank_run,rank_window_handover,43)

TESTS += rank_reentry
rank_reentry_DEPS := $(RANK_TB)
rank_reentry_CMD := $(call rank_run,rank_reentry,44)

TESTS += rank_fairness_sliding
rank_fairness_sliding_DEPS := $(RANK_TB)
rank_fairness_sliding_CMD := $(call rank_run,rank_fairness_sliding,41)

TESTS += rank_large_row_share
rank_large_row_share_DEPS := $(RANK_TB)
rank_large_row_share_CMD := $(call rank_run,rank_large_row_share,42)

TESTS += rank_bus_busy
rank_bus_busy_DEPS := $(RANK_TB)
rank_bus_busy_CMD := $(call rank_run,rank_bus_busy,32)

# Sixteen tenants of 256-row bags, every mailbox FIFO full, read latency 20
TESTS += rank_bus_busy_long
rank_bus_busy_long_DEPS := $(RANK_TB)
rank_bus_busy_long_CMD := $(call rank_run,rank_bus_busy_long,59)

TESTS += rank_full_rate
rank_full_rate_DEPS := $(RANK_TB)
rank_full_rate_CMD := $(call rank_run,rank_full_rate,58)
# rank_full_rate: one- and two-row BF16 bags need eight chunk reads of their FP32 partial per
#   1.5 rows, and the host's eight reads in flight per rank at the result unit's read latency
#   carry about 0.56 reads per cycle, so each data bus is busy only about 37% of the time.
KNOWN_FAIL += rank_full_rate

TESTS += rank_fairness
rank_fairness_DEPS := $(RANK_TB)
rank_fairness_CMD := $(call rank_run,rank_fairness,33)

TESTS += rank_first_burst rank_first_burst_int4 rank_first_burst_one_bank rank_first_burst_all_one_bank
rank_first_burst_DEPS := $(RANK_TB)
rank_first_burst_CMD := $(call rank_run,rank_first_burst,34)
rank_first_burst_int4_DEPS := $(RANK_TB)
rank_first_burst_int4_CMD := $(call rank_run,rank_first_burst_int4,35)
rank_first_burst_one_bank_DEPS := $(RANK_TB)
rank_first_burst_one_bank_CMD := $(call rank_run,rank_first_burst_one_bank,36)

TESTS += rank_first_burst_large_rows
rank_first_burst_large_rows_DEPS := $(RANK_TB)
rank_first_burst_large_rows_CMD := $(call rank_run,rank_first_burst_large_rows,47)

rank_first_burst_all_one_bank_DEPS := $(RANK_TB)
rank_first_burst_all_one_bank_CMD := $(call rank_run,rank_first_burst_all_one_bank,37)

# COVER POINTS
# Every mailbox FIFO at its depth with the window closed, every term FIFO full, special values
# in every format, a wrap of the link tag and one row read for two tenants
TESTS += rank_mailbox_depths rank_term_full rank_fp_specials rank_epoch_wrap rank_shared_rows
rank_mailbox_depths_DEPS := $(RANK_TB)
rank_mailbox_depths_CMD := $(call rank_run,rank_mailbox_depths,50)
rank_term_full_DEPS := $(RANK_TB)
rank_term_full_CMD := $(call rank_run,rank_term_full,51)
rank_fp_specials_DEPS := $(RANK_TB)
rank_fp_specials_CMD := $(call rank_run,rank_fp_specials,52)
rank_epoch_wrap_DEPS := $(RANK_TB)
rank_epoch_wrap_CMD := $(call rank_run,rank_epoch_wrap,53)
rank_shared_rows_DEPS := $(RANK_TB)
rank_shared_rows_CMD := $(call rank_run,rank_shared_rows,54)

# PICKS THAT MEET
# One or two 64-byte rows queued when the next packet arrives, two tenants alternating, a
# deterministic term FIFO one or two places from full, abort slot and abort tenant while rows of
# the slot or tenant are picked, a new tenant's first burst right after its flush, end-only and
# abort-marked bag ends, a tenant at its slot quota, mailbox FIFOs at their depth, and the last
# entries of a read queue or the return buffer
TESTS += rank_pick_next_packet rank_pick_alternate rank_pick_term_ring rank_pick_abort rank_pick_abort_tenant \
	rank_pick_flush_first_burst rank_pick_end_only rank_pick_quota rank_pick_mailbox_limit rank_pick_queue_room \
	rank_pick_buffer_room
rank_pick_next_packet_DEPS := $(RANK_TB)
rank_pick_next_packet_CMD := $(call rank_run,rank_pick_next_packet,61)
rank_pick_alternate_DEPS := $(RANK_TB)
rank_pick_alternate_CMD := $(call rank_run,rank_pick_alternate,62)
rank_pick_term_ring_DEPS := $(RANK_TB)
rank_pick_term_ring_CMD := $(call rank_run,rank_pick_term_ring,63)
rank_pick_abort_DEPS := $(RANK_TB)
rank_pick_abort_CMD := $(call rank_run,rank_pick_abort,64)
rank_pick_abort_tenant_DEPS := $(RANK_TB)
rank_pick_abort_tenant_CMD := $(call rank_run,rank_pick_abort_tenant,69)
rank_pick_flush_first_burst_DEPS := $(RANK_TB)
rank_pick_flush_first_burst_CMD := $(call rank_run,rank_pick_flush_first_burst,72)
rank_pick_end_only_DEPS := $(RANK_TB)
rank_pick_end_only_CMD := $(call rank_run,rank_pick_end_only,65)
rank_pick_quota_DEPS := $(RANK_TB)
rank_pick_quota_CMD := $(call rank_run,rank_pick_quota,66)
rank_pick_mailbox_limit_DEPS := $(RANK_TB)
rank_pick_mailbox_limit_CMD := $(call rank_run,rank_pick_mailbox_limit,67)
rank_pick_queue_room_DEPS := $(RANK_TB)
rank_pick_queue_room_CMD := $(call rank_run,rank_pick_queue_room,70)
rank_pick_buffer_room_DEPS := $(RANK_TB)
rank_pick_buffer_room_CMD := $(call rank_run,rank_pick_buffer_room,71)

# Two backlogged tenants of 64-byte and 1 KiB rows, on row hits and on random rows: rows per
# cycle and data bus busy
TESTS += rank_pick_rate
rank_pick_rate_DEPS := $(RANK_TB)
rank_pick_rate_CMD := $(call rank_run,rank_pick_rate,60)

# Uncorrectable beats in the parameter burst of INT8 and INT4 rows, in both modes
TESTS += rank_ecc_param_burst
rank_ecc_param_burst_DEPS := $(RANK_TB)
rank_ecc_param_burst_CMD := $(call rank_run,rank_ecc_param_burst,68)
