// Rank engine of the DDR5 buffer chip.
module cnmp_rank_top
  import cnmp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // PACKET PORT
    input  logic                        ctl_rank_pkt_wr_valid,
    input  pkt_hdr_t                    ctl_rank_pkt_wr_hdr,
    input  logic        [PAYLOAD_W-1:0] ctl_rank_pkt_wr_payload,
    input  logic                        ctl_rank_pkt_rd_valid,
    input  pkt_rd_req_t                 ctl_rank_pkt_rd_req,
    output logic                        rank_ctl_pkt_rsp_valid,
    output rsp_hdr_t                    rank_ctl_pkt_rsp_hdr,
    output logic        [PAYLOAD_W-1:0] rank_ctl_pkt_rsp_payload,

    // WINDOW
    input  logic ctl_rank_win_grant,
    input  logic ctl_rank_win_close,
    output logic rank_ctl_win_released,

    // DRAM SUBCHANNELS
    output logic      [NUM_SUBCH-1:0]                  rank_dram_cmd_valid,
    output dram_cmd_t [NUM_SUBCH-1:0]                  rank_dram_cmd,
    input  logic      [NUM_SUBCH-1:0]                  dram_rank_rd_valid,
    input  logic      [NUM_SUBCH-1:0][DRAM_DATA_W-1:0] dram_rank_rd_data
);

  localparam int AccWordWidth = $clog2(ACC_WORDS_PER_COPY);
  localparam int EccCountWidth = 5;
  localparam int RbFreeWidth = 2;
  localparam int RdSeqWidth = 8;
  localparam int TermPosWidth = COPY_W + AccWordWidth + 1;

  logic rank_rst_n;

  // CONFIGURATION
  rank_cfg_t regs_cfg;
  rank_tenant_cfg_t [NUM_TENANTS-1:0] regs_tenant_cfg;
  rank_table_t [NUM_TABLES-1:0] regs_tables;

  logic mbx_regs_wr_valid;
  logic mbx_regs_rd_valid;
  logic [REG_ADDR_W-1:0] mbx_regs_addr;
  logic [REG_DATA_W-1:0] mbx_regs_wdata;
  logic [RdSeqWidth-1:0] regs_res_rd_seq;
  logic [REG_ADDR_W-1:0] regs_res_rd_addr;
  logic [REG_DATA_W-1:0] regs_res_rd_data;

  logic mbx_regs_proto_err_valid;
  logic [TENANT_W-1:0] mbx_regs_proto_err_tenant;
  logic ag_regs_bounds_err_valid;
  logic [TENANT_W-1:0] ag_regs_bounds_err_tenant;
  logic rr_regs_ecc_corr_valid;
  logic [TENANT_W-1:0] rr_regs_ecc_corr_tenant;
  logic [EccCountWidth-1:0] rr_regs_ecc_corr_count;
  logic rr_regs_ecc_uncorr_valid;
  logic [TENANT_W-1:0] rr_regs_ecc_uncorr_tenant;

  // MAILBOX, SCHEDULER AND SLOTS
  logic [NUM_TENANTS-1:0] mbx_sched_ready;
  row_cost_t [NUM_TENANTS-1:0] mbx_sched_cost;
  logic mbx_sched_room;
  logic sched_mbx_pick_valid;
  logic [TENANT_W-1:0] sched_mbx_pick_tenant;
  logic [NUM_TENANTS-1:0] mbx_sched_ready_after;
  row_cost_t [NUM_TENANTS-1:0] mbx_sched_cost_after;
  logic mbx_sched_cancel;

  logic [NUM_TENANTS-1:0] slots_mbx_quota_ok;
  logic mbx_slots_open_valid;
  logic [RSLOT_W-1:0] mbx_slots_open_slot;
  slot_state_t mbx_slots_open_state;
  logic mbx_slots_abort_slot_valid;
  logic mbx_slots_abort_tenant_valid;
  logic mbx_slots_abort_all_valid;
  logic [RSLOT_W-1:0] mbx_slots_abort_slot;
  logic [TENANT_W-1:0] mbx_slots_abort_tenant;
  logic [NUM_TENANTS-1:0] mbx_slots_fifo_empty;

  logic mbx_ag_row_valid;
  row_req_t mbx_ag_row;
  logic ag_mbx_row_ready;

  logic [NUM_SUBCH-1:0] ds_sched_rq_free;
  logic [RbFreeWidth-1:0] rr_sched_rb_free;
  logic ag_sched_ret_valid;
  credit_ret_t ag_sched_ret;

  logic slots_rd_open_valid;
  logic [RSLOT_W-1:0] slots_rd_open_slot;
  slot_state_t [RANK_SLOTS-1:0] slots_state;
  slot_state_t [RANK_SLOTS-1:0] slots_next_state;
  logic [RANK_SLOTS-1:0] slots_res_free;
  logic [NUM_TENANTS-1:0] slots_res_tenant_idle;
  logic res_slots_free_valid;
  logic [RSLOT_W-1:0] res_slots_free_slot;

  logic [NUM_TENANTS-1:0][CREDIT_W-1:0] mbx_res_credits;
  logic [NUM_TENANTS-1:0] mbx_res_fifo_empty;
  logic [EPOCH_W-1:0] mbx_res_epoch;

  // ADDRESS GENERATOR TO MEMORY PATH
  logic rr_ag_free_valid;
  logic [RB_IDX_W-1:0] rr_ag_free_idx;
  logic ag_rr_alloc_valid;
  rb_meta_t ag_rr_alloc_meta;
  logic ag_rd_slot_alloc_valid;
  logic [RSLOT_W-1:0] ag_rd_slot_alloc_slot;
  logic ag_res_abort_end_valid;
  logic [RSLOT_W-1:0] ag_res_abort_end_slot;
  logic [NUM_SUBCH-1:0] ag_ds_req_valid;
  rq_req_t [NUM_SUBCH-1:0] ag_ds_req;
  logic [NUM_SUBCH-1:0] ds_rr_rd_valid;
  logic [NUM_SUBCH-1:0][RB_IDX_W-1:0] ds_rr_rd_idx;
  logic [NUM_SUBCH-1:0] ds_rr_discard_valid;
  logic [NUM_SUBCH-1:0][RB_IDX_W-1:0] ds_rr_discard_idx;

  logic [NUM_SUBCH-1:0] win_ds_open;
  logic [NUM_SUBCH-1:0] win_ds_act_allow;
  logic [NUM_SUBCH-1:0] win_ds_prea_req;
  logic [NUM_SUBCH-1:0] ds_win_prea_ready;
  logic [NUM_SUBCH-1:0] ds_win_prea_issued;

  // READ RETURN, REDUCTION AND RESULT
  logic rr_rd_valid;
  rr_burst_t rr_rd_burst;
  logic rd_rr_ready;

  logic [RANK_SLOTS-1:0] rd_res_complete;
  logic [RANK_SLOTS-1:0] rd_res_error;
  logic [RANK_SLOTS-1:0][CAUSE_W-1:0] rd_res_cause;
  logic [RANK_SLOTS-1:0][ACC_COPIES-1:0] rd_res_touched;
  logic [RANK_SLOTS-1:0][TERM_COUNT_W-1:0] rd_res_term_avail;
  logic [RANK_SLOTS-1:0][TermPosWidth-1:0] rd_res_term_head;
  logic res_rd_acc_rd_valid;
  logic [RSLOT_W-1:0] res_rd_acc_rd_slot;
  logic [AccWordWidth-1:0] res_rd_acc_rd_word;
  logic rd_res_acc_rd_valid;
  logic [ACC_COPIES-1:0][ACC_WORD_W-1:0] rd_res_acc_rd_data;
  logic res_rd_term_pop_valid;
  logic [RSLOT_W-1:0] res_rd_term_pop_slot;
  logic rd_sched_term_free_valid;
  logic [RSLOT_W-1:0] rd_sched_term_free_slot;

  // RESET
  cnmp_rst_sync u_rst_sync (
      .clk      (clk),
      .in_rst_n (rst_n),
      .out_rst_n(rank_rst_n)
  );

  // REGISTERS
  cnmp_rank_regs u_regs (
      .clk                      (clk),
      .rst_n                    (rank_rst_n),
      .mbx_regs_wr_valid        (mbx_regs_wr_valid),
      .mbx_regs_rd_valid        (mbx_regs_rd_valid),
      .mbx_regs_addr            (mbx_regs_addr),
      .mbx_regs_wdata           (mbx_regs_wdata),
      .mbx_regs_proto_err_valid (mbx_regs_proto_err_valid),
      .mbx_regs_proto_err_tenant(mbx_regs_proto_err_tenant),
      .ag_regs_bounds_err_valid (ag_regs_bounds_err_valid),
      .ag_regs_bounds_err_tenant(ag_regs_bounds_err_tenant),
      .rr_regs_ecc_corr_valid   (rr_regs_ecc_corr_valid),
      .rr_regs_ecc_corr_tenant  (rr_regs_ecc_corr_tenant),
      .rr_regs_ecc_corr_count   (rr_regs_ecc_corr_count),
      .rr_regs_ecc_uncorr_valid (rr_regs_ecc_uncorr_valid),
      .rr_regs_ecc_uncorr_tenant(rr_regs_ecc_uncorr_tenant),
      .regs_cfg                 (regs_cfg),
      .regs_tenant_cfg          (regs_tenant_cfg),
      .regs_tables              (regs_tables),
      .regs_res_rd_seq          (regs_res_rd_seq),
      .regs_res_rd_addr         (regs_res_rd_addr),
      .regs_res_rd_data         (regs_res_rd_data)
  );

  // MAILBOX AND DECODER
  cnmp_rank_mailbox u_mailbox (
      .clk                         (clk),
      .rst_n                       (rank_rst_n),
      .regs_tenant_cfg             (regs_tenant_cfg),
      .regs_tables                 (regs_tables),
      .ctl_rank_pkt_wr_valid       (ctl_rank_pkt_wr_valid),
      .ctl_rank_pkt_wr_hdr         (ctl_rank_pkt_wr_hdr),
      .ctl_rank_pkt_wr_payload     (ctl_rank_pkt_wr_payload),
      .mbx_regs_wr_valid           (mbx_regs_wr_valid),
      .mbx_regs_rd_valid           (mbx_regs_rd_valid),
      .mbx_regs_addr               (mbx_regs_addr),
      .mbx_regs_wdata              (mbx_regs_wdata),
      .mbx_regs_proto_err_valid    (mbx_regs_proto_err_valid),
      .mbx_regs_proto_err_tenant   (mbx_regs_proto_err_tenant),
      .mbx_sched_ready             (mbx_sched_ready),
      .mbx_sched_cost              (mbx_sched_cost),
      .mbx_sched_ready_after       (mbx_sched_ready_after),
      .mbx_sched_cost_after        (mbx_sched_cost_after),
      .mbx_sched_room              (mbx_sched_room),
      .mbx_sched_cancel            (mbx_sched_cancel),
      .sched_mbx_pick_valid        (sched_mbx_pick_valid),
      .sched_mbx_pick_tenant       (sched_mbx_pick_tenant),
      .rd_mbx_term_free_valid      (rd_sched_term_free_valid),
      .rd_mbx_term_free_slot       (rd_sched_term_free_slot),
      .slots_state                 (slots_state),
      .slots_next_state            (slots_next_state),
      .slots_mbx_quota_ok          (slots_mbx_quota_ok),
      .mbx_slots_open_valid        (mbx_slots_open_valid),
      .mbx_slots_open_slot         (mbx_slots_open_slot),
      .mbx_slots_open_state        (mbx_slots_open_state),
      .mbx_slots_abort_slot_valid  (mbx_slots_abort_slot_valid),
      .mbx_slots_abort_tenant_valid(mbx_slots_abort_tenant_valid),
      .mbx_slots_abort_all_valid   (mbx_slots_abort_all_valid),
      .mbx_slots_abort_slot        (mbx_slots_abort_slot),
      .mbx_slots_abort_tenant      (mbx_slots_abort_tenant),
      .mbx_slots_fifo_empty        (mbx_slots_fifo_empty),
      .mbx_ag_row_valid            (mbx_ag_row_valid),
      .mbx_ag_row                  (mbx_ag_row),
      .ag_mbx_row_ready            (ag_mbx_row_ready),
      .mbx_res_credits             (mbx_res_credits),
      .mbx_res_fifo_empty          (mbx_res_fifo_empty),
      .mbx_res_epoch               (mbx_res_epoch)
  );

  // TENANT SCHEDULER
  cnmp_rank_sched u_sched (
      .clk                  (clk),
      .rst_n                (rank_rst_n),
      .regs_tenant_cfg      (regs_tenant_cfg),
      .mbx_sched_ready      (mbx_sched_ready),
      .mbx_sched_cost       (mbx_sched_cost),
      .mbx_sched_ready_after(mbx_sched_ready_after),
      .mbx_sched_cost_after (mbx_sched_cost_after),
      .mbx_sched_room       (mbx_sched_room),
      .mbx_sched_cancel     (mbx_sched_cancel),
      .sched_mbx_pick_valid (sched_mbx_pick_valid),
      .sched_mbx_pick_tenant(sched_mbx_pick_tenant),
      .ds_sched_rq_free     (ds_sched_rq_free),
      .rr_sched_rb_free     (rr_sched_rb_free),
      .ag_sched_ret_valid   (ag_sched_ret_valid),
      .ag_sched_ret         (ag_sched_ret),
      .ag_rr_alloc_valid    (ag_rr_alloc_valid),
      .ag_rr_alloc_meta     (ag_rr_alloc_meta),
      .rr_ag_free_idx       (rr_ag_free_idx),
      .ds_rr_rd_valid       (ds_rr_rd_valid),
      .ds_rr_rd_idx         (ds_rr_rd_idx),
      .ds_rr_discard_valid  (ds_rr_discard_valid),
      .ds_rr_discard_idx    (ds_rr_discard_idx)
  );

  // SLOT TABLE
  cnmp_rank_slots u_slots (
      .clk                         (clk),
      .rst_n                       (rank_rst_n),
      .regs_tenant_cfg             (regs_tenant_cfg),
      .mbx_slots_open_valid        (mbx_slots_open_valid),
      .mbx_slots_open_slot         (mbx_slots_open_slot),
      .mbx_slots_open_state        (mbx_slots_open_state),
      .mbx_slots_abort_slot_valid  (mbx_slots_abort_slot_valid),
      .mbx_slots_abort_tenant_valid(mbx_slots_abort_tenant_valid),
      .mbx_slots_abort_all_valid   (mbx_slots_abort_all_valid),
      .mbx_slots_abort_slot        (mbx_slots_abort_slot),
      .mbx_slots_abort_tenant      (mbx_slots_abort_tenant),
      .mbx_slots_fifo_empty        (mbx_slots_fifo_empty),
      .slots_mbx_quota_ok          (slots_mbx_quota_ok),
      .res_slots_free_valid        (res_slots_free_valid),
      .res_slots_free_slot         (res_slots_free_slot),
      .slots_rd_open_valid         (slots_rd_open_valid),
      .slots_rd_open_slot          (slots_rd_open_slot),
      .slots_state                 (slots_state),
      .slots_next_state            (slots_next_state),
      .slots_res_free              (slots_res_free),
      .slots_res_tenant_idle       (slots_res_tenant_idle)
  );

  // ADDRESS GENERATOR
  cnmp_rank_addr_gen u_addr_gen (
      .clk                      (clk),
      .rst_n                    (rank_rst_n),
      .regs_cfg                 (regs_cfg),
      .regs_tables              (regs_tables),
      .mbx_ag_row_valid         (mbx_ag_row_valid),
      .mbx_ag_row               (mbx_ag_row),
      .ag_mbx_row_ready         (ag_mbx_row_ready),
      .ag_sched_ret_valid       (ag_sched_ret_valid),
      .ag_sched_ret             (ag_sched_ret),
      .ag_regs_bounds_err_valid (ag_regs_bounds_err_valid),
      .ag_regs_bounds_err_tenant(ag_regs_bounds_err_tenant),
      .rr_ag_free_valid         (rr_ag_free_valid),
      .rr_ag_free_idx           (rr_ag_free_idx),
      .ag_rr_alloc_valid        (ag_rr_alloc_valid),
      .ag_rr_alloc_meta         (ag_rr_alloc_meta),
      .ag_rd_slot_alloc_valid   (ag_rd_slot_alloc_valid),
      .ag_rd_slot_alloc_slot    (ag_rd_slot_alloc_slot),
      .ag_res_abort_end_valid   (ag_res_abort_end_valid),
      .ag_res_abort_end_slot    (ag_res_abort_end_slot),
      .ag_ds_req_valid          (ag_ds_req_valid),
      .ag_ds_req                (ag_ds_req)
  );

  // WINDOW CONTROLLER
  cnmp_rank_window u_window (
      .clk                  (clk),
      .rst_n                (rank_rst_n),
      .regs_cfg             (regs_cfg),
      .ctl_rank_win_grant   (ctl_rank_win_grant),
      .ctl_rank_win_close   (ctl_rank_win_close),
      .rank_ctl_win_released(rank_ctl_win_released),
      .win_ds_open          (win_ds_open),
      .win_ds_act_allow     (win_ds_act_allow),
      .win_ds_prea_req      (win_ds_prea_req),
      .ds_win_prea_ready    (ds_win_prea_ready),
      .ds_win_prea_issued   (ds_win_prea_issued)
  );

  // DRAM SCHEDULERS
  for (genvar i = 0; i < NUM_SUBCH; i++) begin : g_subch
    cnmp_rank_dram_sched u_dram_sched (
        .clk                (clk),
        .rst_n              (rank_rst_n),
        .regs_cfg           (regs_cfg),
        .ag_ds_req_valid    (ag_ds_req_valid[i]),
        .ag_ds_req          (ag_ds_req[i]),
        .ds_sched_rq_free   (ds_sched_rq_free[i]),
        .slots_state        (slots_state),
        .ds_rr_rd_valid     (ds_rr_rd_valid[i]),
        .ds_rr_rd_idx       (ds_rr_rd_idx[i]),
        .ds_rr_discard_valid(ds_rr_discard_valid[i]),
        .ds_rr_discard_idx  (ds_rr_discard_idx[i]),
        .rank_dram_cmd_valid(rank_dram_cmd_valid[i]),
        .rank_dram_cmd      (rank_dram_cmd[i]),
        .win_ds_open        (win_ds_open[i]),
        .win_ds_act_allow   (win_ds_act_allow[i]),
        .win_ds_prea_req    (win_ds_prea_req[i]),
        .ds_win_prea_ready  (ds_win_prea_ready[i]),
        .ds_win_prea_issued (ds_win_prea_issued[i])
    );
  end

  // READ RETURN
  cnmp_rank_read_return u_read_return (
      .clk                      (clk),
      .rst_n                    (rank_rst_n),
      .dram_rank_rd_valid       (dram_rank_rd_valid),
      .dram_rank_rd_data        (dram_rank_rd_data),
      .ds_rr_rd_valid           (ds_rr_rd_valid),
      .ds_rr_rd_idx             (ds_rr_rd_idx),
      .ds_rr_discard_valid      (ds_rr_discard_valid),
      .ds_rr_discard_idx        (ds_rr_discard_idx),
      .slots_state              (slots_state),
      .rr_ag_free_valid         (rr_ag_free_valid),
      .rr_ag_free_idx           (rr_ag_free_idx),
      .ag_rr_alloc_valid        (ag_rr_alloc_valid),
      .ag_rr_alloc_meta         (ag_rr_alloc_meta),
      .rr_sched_rb_free         (rr_sched_rb_free),
      .rr_regs_ecc_corr_valid   (rr_regs_ecc_corr_valid),
      .rr_regs_ecc_corr_tenant  (rr_regs_ecc_corr_tenant),
      .rr_regs_ecc_corr_count   (rr_regs_ecc_corr_count),
      .rr_regs_ecc_uncorr_valid (rr_regs_ecc_uncorr_valid),
      .rr_regs_ecc_uncorr_tenant(rr_regs_ecc_uncorr_tenant),
      .rr_rd_valid              (rr_rd_valid),
      .rr_rd_burst              (rr_rd_burst),
      .rd_rr_ready              (rd_rr_ready)
  );

  // REDUCTION
  cnmp_rank_reduce u_reduce (
      .clk                   (clk),
      .rst_n                 (rank_rst_n),
      .rr_rd_valid           (rr_rd_valid),
      .rr_rd_burst           (rr_rd_burst),
      .rd_rr_ready           (rd_rr_ready),
      .ag_rd_slot_alloc_valid(ag_rd_slot_alloc_valid),
      .ag_rd_slot_alloc_slot (ag_rd_slot_alloc_slot),
      .slots_rd_open_valid   (slots_rd_open_valid),
      .slots_rd_open_slot    (slots_rd_open_slot),
      .slots_state           (slots_state),
      .rd_res_complete       (rd_res_complete),
      .rd_res_error          (rd_res_error),
      .rd_res_cause          (rd_res_cause),
      .rd_res_touched        (rd_res_touched),
      .rd_res_term_avail     (rd_res_term_avail),
      .rd_res_term_head      (rd_res_term_head),
      .res_rd_acc_rd_valid   (res_rd_acc_rd_valid),
      .res_rd_acc_rd_slot    (res_rd_acc_rd_slot),
      .res_rd_acc_rd_word    (res_rd_acc_rd_word),
      .rd_res_acc_rd_valid   (rd_res_acc_rd_valid),
      .rd_res_acc_rd_data    (rd_res_acc_rd_data),
      .res_rd_term_pop_valid (res_rd_term_pop_valid),
      .res_rd_term_pop_slot  (res_rd_term_pop_slot),
      .rd_sched_term_free_valid(rd_sched_term_free_valid),
      .rd_sched_term_free_slot (rd_sched_term_free_slot)
  );

  // RESULT PACKER
  cnmp_rank_result u_result (
      .clk                     (clk),
      .rst_n                   (rank_rst_n),
      .ctl_rank_pkt_rd_valid   (ctl_rank_pkt_rd_valid),
      .ctl_rank_pkt_rd_req     (ctl_rank_pkt_rd_req),
      .rank_ctl_pkt_rsp_valid  (rank_ctl_pkt_rsp_valid),
      .rank_ctl_pkt_rsp_hdr    (rank_ctl_pkt_rsp_hdr),
      .rank_ctl_pkt_rsp_payload(rank_ctl_pkt_rsp_payload),
      .regs_cfg                (regs_cfg),
      .regs_tables             (regs_tables),
      .regs_res_rd_seq         (regs_res_rd_seq),
      .regs_res_rd_addr        (regs_res_rd_addr),
      .regs_res_rd_data        (regs_res_rd_data),
      .mbx_res_credits         (mbx_res_credits),
      .mbx_res_fifo_empty      (mbx_res_fifo_empty),
      .mbx_res_epoch           (mbx_res_epoch),
      .mbx_ag_row_valid        (mbx_ag_row_valid),
      .mbx_ag_row              (mbx_ag_row),
      .ag_mbx_row_ready        (ag_mbx_row_ready),
      .ag_res_abort_end_valid  (ag_res_abort_end_valid),
      .ag_res_abort_end_slot   (ag_res_abort_end_slot),
      .slots_state             (slots_state),
      .slots_res_free          (slots_res_free),
      .slots_res_tenant_idle   (slots_res_tenant_idle),
      .res_slots_free_valid    (res_slots_free_valid),
      .res_slots_free_slot     (res_slots_free_slot),
      .rd_res_complete         (rd_res_complete),
      .rd_res_error            (rd_res_error),
      .rd_res_cause            (rd_res_cause),
      .rd_res_touched          (rd_res_touched),
      .rd_res_term_avail       (rd_res_term_avail),
      .rd_res_term_head        (rd_res_term_head),
      .res_rd_acc_rd_valid     (res_rd_acc_rd_valid),
      .res_rd_acc_rd_slot      (res_rd_acc_rd_slot),
      .res_rd_acc_rd_word      (res_rd_acc_rd_word),
      .rd_res_acc_rd_valid     (rd_res_acc_rd_valid),
      .rd_res_acc_rd_data      (rd_res_acc_rd_data),
      .res_rd_term_pop_valid   (res_rd_term_pop_valid),
      .res_rd_term_pop_slot    (res_rd_term_pop_slot)
  );

endmodule
