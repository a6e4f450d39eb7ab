// Cover points of the rank engine test plan.
module cnmp_rank_cover
  import cnmp_pkg::*;
#(
    localparam int Banks = BANKS_PER_SUBCH,
    localparam int Groups = 2 ** BG_W,
    localparam int BankIdxW = BG_W + BANK_W,
    localparam int RowBursts1k = 16
) (
    input logic clk,
    input logic rst_n,

    // Only some fields of the structures are sampled.
    /* verilator lint_off UNUSEDSIGNAL */
    input rank_cfg_t                          regs_cfg,
    input rank_tenant_cfg_t [NUM_TENANTS-1:0] regs_tenant_cfg,

    // MAILBOX AND SLOTS
    input logic [NUM_TENANTS-1:0][MBX_DEPTH_W-1:0] mbx_count_q,
    input logic                                    mbx_wr_drop,
    input logic [MBX_DEPTH_W-1:0]                  mbx_wr_depth,
    input logic [NUM_TENANTS-1:0]                  slots_mbx_quota_ok,
    input logic [NUM_TENANTS-1:0][CREDIT_W-1:0]    mbx_res_credits,
    input logic [EPOCH_W-1:0]                      mbx_res_epoch,

    // ADDRESS GENERATOR AND READ QUEUES
    input logic                                    ag_rr_alloc_valid,
    input rb_meta_t                                ag_rr_alloc_meta,
    input logic     [NUM_SUBCH-1:0]                ag_ds_req_valid,
    input rq_req_t  [NUM_SUBCH-1:0]                ag_ds_req,
    input logic     [NUM_SUBCH-1:0]                ds_rr_rd_valid,
    input logic     [NUM_SUBCH-1:0][ RB_IDX_W-1:0] ds_rr_rd_idx,
    input logic     [NUM_SUBCH-1:0][RQ_ENTRIES-1:0] rq_entry_valid_q,
    input logic     [NUM_SUBCH-1:0][     Banks-1:0] ds_capped,
    input logic     [NUM_SUBCH-1:0][     Banks-1:0] ds_bank_open,
    input logic     [NUM_SUBCH-1:0]                ds_ap_cand_valid_q,
    input logic     [NUM_SUBCH-1:0]                ds_ap_cand_act_q,

    // DRAM COMMANDS AND WINDOW
    input logic      [NUM_SUBCH-1:0] rank_dram_cmd_valid,
    input dram_cmd_t [NUM_SUBCH-1:0] rank_dram_cmd,
    input logic                      ctl_rank_win_close,
    input logic      [NUM_SUBCH-1:0] win_ds_open,

    // READ RETURN
    input logic [   RB_ENTRIES-1:0]                      rb_busy_q,
    input logic [    NUM_SUBCH-1:0]                      ecc_half_take,
    input logic [    NUM_SUBCH-1:0]                      ecc_second_half_q,
    input logic [    NUM_SUBCH-1:0][BEATS_PER_CYCLE-1:0] ecc_half_corr_q,
    input logic                                          rr_rd_valid,
    input rr_burst_t                                     rr_rd_burst,
    input logic                                          rd_rr_ready,

    // PACKET PORT
    input logic        ctl_rank_pkt_rd_valid,
    input pkt_rd_req_t ctl_rank_pkt_rd_req,
    input logic        ctl_rank_pkt_wr_valid,
    input pkt_hdr_t    ctl_rank_pkt_wr_hdr,
    input logic [RANK_SLOTS-1:0] rd_res_complete,
    input logic        rank_ctl_pkt_rsp_valid,
    input rsp_hdr_t    rank_ctl_pkt_rsp_hdr,
    input logic [PAYLOAD_W-1:0] rank_ctl_pkt_rsp_payload,

    // SLOTS, TERMS AND COUNTERS
    input slot_state_t [RANK_SLOTS-1:0]                   slots_state,
    input logic        [RANK_SLOTS-1:0][TERM_COUNT_W-1:0] rd_res_term_avail,
    input logic                                           mbx_regs_proto_err_valid
    /* verilator lint_on UNUSEDSIGNAL */
);

  typedef logic [TIMING_W-1:0] since_t;

  localparam since_t Long = '1;

  function automatic since_t step(since_t value);
    return (value == Long) ? Long : value + since_t'(1);
  endfunction

  dram_timing_t timing;

  assign timing = regs_cfg.timing;

  // FORMATS, OPS AND MODES
  // The rank sees SUM and MEAN alike, so its op is the weighted flag.
  /* verilator lint_off UNUSEDSIGNAL */
  rb_meta_t reduce_meta;
  /* verilator lint_on UNUSEDSIGNAL */
  logic reduce_take;

  assign reduce_meta = rr_rd_burst.meta;
  assign reduce_take = rr_rd_valid && rd_rr_ready && !reduce_meta.marker;

  // The members that Verilator adds to a covergroup show as unused.
  /* verilator lint_off UNUSEDSIGNAL */
  covergroup cg_rank_format @(posedge clk iff (rst_n && reduce_take));
    fmt: coverpoint reduce_meta.fmt {bins fp32 = {FMT_FP32}; bins fp16 = {FMT_FP16}; bins bf16 = {FMT_BF16}; bins int8 = {FMT_INT8}; bins int4 = {FMT_INT4};}
    weighted: coverpoint reduce_meta.weighted {bins plain = {1'b0}; bins weighted = {1'b1};}
    mode: coverpoint reduce_meta.det {bins default_mode = {1'b0}; bins det = {1'b1};}
    dim: coverpoint reduce_meta.dim {bins dim16 = {16}; bins dim256 = {256};}
    row: coverpoint reduce_meta.row_bursts {bins row64 = {1}; bins row1k = {16};}
    fmt_weighted_mode: cross fmt, weighted, mode;
  endgroup

  /* verilator lint_on UNUSEDSIGNAL */

  cg_rank_format format_cover = new();

  cp_int_param_later_burst :
  cover property (@(posedge clk) disable iff (!rst_n)
      ag_rr_alloc_valid && ag_rr_alloc_meta.param_burst && (ag_rr_alloc_meta.burst_idx != '0));

  // WINDOW CLOSE
  // A burst is in the middle of a 1 KiB row when it is neither among the first two nor the
  // last two of the row, which alternate between the subchannels.
  logic [RB_ENTRIES-1:0] rb_mid_row_q;
  logic alloc_mid_row_q;
  logic [NUM_SUBCH-1:0] last_rd_mid_row_q;
  logic close_q;
  logic close_start;

  always_ff @(posedge clk) begin
    if (ag_rr_alloc_valid) begin
      alloc_mid_row_q <= (ag_rr_alloc_meta.row_bursts == ROW_BURSTS_W'(RowBursts1k))
          && (ag_rr_alloc_meta.burst_idx > BURST_IDX_W'(1))
          && (ag_rr_alloc_meta.burst_idx < BURST_IDX_W'(RowBursts1k - 2));
    end
    for (int s = 0; s < NUM_SUBCH; s++) begin
      if (ag_ds_req_valid[s]) rb_mid_row_q[ag_ds_req[s].rb_idx] <= alloc_mid_row_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_rd_mid_row_q <= '0;
      close_q <= 1'b0;
    end else begin
      for (int s = 0; s < NUM_SUBCH; s++) begin
        if (ds_rr_rd_valid[s]) last_rd_mid_row_q[s] <= rb_mid_row_q[ds_rr_rd_idx[s]];
      end
      close_q <= ctl_rank_win_close;
    end
  end

  assign close_start = ctl_rank_win_close && !close_q && win_ds_open[0];

  cp_window_close_mid_row :
  cover property (@(posedge clk) disable iff (!rst_n) close_start && (last_rd_mid_row_q != '0));

  cp_window_close_banks_open :
  cover property (@(posedge clk) disable iff (!rst_n) close_start && (ds_bank_open != '0));

  cp_window_close_banks_closed :
  cover property (@(posedge clk) disable iff (!rst_n) close_start && (ds_bank_open == '0));

  cp_window_close_act_select :
  cover property (@(posedge clk) disable iff (!rst_n)
      close_start && ((ds_ap_cand_valid_q & ds_ap_cand_act_q) != '0));

  // TIMING PARAMETERS
  // A parameter binds a command when the command issues in the first cycle it allows.
  logic [NUM_SUBCH-1:0] bind_rcd;
  logic [NUM_SUBCH-1:0] bind_rp;
  logic [NUM_SUBCH-1:0] bind_ras;
  logic [NUM_SUBCH-1:0] bind_rc;
  logic [NUM_SUBCH-1:0] bind_ccd_s;
  logic [NUM_SUBCH-1:0] bind_ccd_l;
  logic [NUM_SUBCH-1:0] bind_rrd_s;
  logic [NUM_SUBCH-1:0] bind_rrd_l;
  logic [NUM_SUBCH-1:0] bind_faw;

  for (genvar s = 0; s < NUM_SUBCH; s++) begin : g_subch
    /* verilator lint_off UNUSEDSIGNAL */
    dram_cmd_t cmd;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [BankIdxW-1:0] bank;
    logic is_act;
    logic is_rd;
    logic is_pre;
    logic is_prea;
    since_t [Banks-1:0] since_act_q;
    since_t [Banks-1:0] since_pre_q;
    since_t [Groups-1:0] since_group_rd_q;
    since_t [Groups-1:0] since_group_act_q;
    since_t since_rd_q;
    since_t [3:0] since_acts_q;  // the last four ACTs, newest first

    assign cmd = rank_dram_cmd[s];
    assign bank = {cmd.bg, cmd.bank};
    assign is_act = rank_dram_cmd_valid[s] && (cmd.op == DRAM_ACT);
    assign is_rd = rank_dram_cmd_valid[s] && (cmd.op == DRAM_RD);
    assign is_pre = rank_dram_cmd_valid[s] && (cmd.op == DRAM_PRE);
    assign is_prea = rank_dram_cmd_valid[s] && (cmd.op == DRAM_PREA);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        since_act_q <= {Banks{Long}};
        since_pre_q <= {Banks{Long}};
        since_group_rd_q <= {Groups{Long}};
        since_group_act_q <= {Groups{Long}};
        since_rd_q <= Long;
        since_acts_q <= {4{Long}};
      end else begin
        for (int b = 0; b < Banks; b++) begin
          since_act_q[b] <= (is_act && (bank == BankIdxW'(b))) ? since_t'(1) : step(since_act_q[b]);
          since_pre_q[b] <= ((is_pre && (bank == BankIdxW'(b))) || is_prea) ? since_t'(1)
              : step(since_pre_q[b]);
        end
        for (int g = 0; g < Groups; g++) begin
          since_group_rd_q[g] <= (is_rd && (cmd.bg == BG_W'(g))) ? since_t'(1)
              : step(since_group_rd_q[g]);
          since_group_act_q[g] <= (is_act && (cmd.bg == BG_W'(g))) ? since_t'(1)
              : step(since_group_act_q[g]);
        end
        since_rd_q <= is_rd ? since_t'(1) : step(since_rd_q);
        for (int k = 0; k < 4; k++) begin
          if (is_act) begin
            since_acts_q[k] <= (k == 0) ? since_t'(1) : step(since_acts_q[k-1]);
          end else begin
            since_acts_q[k] <= step(since_acts_q[k]);
          end
        end
      end
    end

    assign bind_rcd[s] = is_rd && (since_act_q[bank] == timing.t_rcd);
    assign bind_ccd_l[s] = is_rd && (since_group_rd_q[cmd.bg] == timing.t_ccd_l);
    assign bind_ccd_s[s] = is_rd && (since_rd_q == timing.t_ccd_s) && (since_group_rd_q[cmd.bg] != since_rd_q);
    assign bind_rp[s] = is_act && (since_pre_q[bank] == timing.t_rp);
    assign bind_rc[s] = is_act && (since_act_q[bank] == timing.t_rc);
    assign bind_rrd_l[s] = is_act && (since_group_act_q[cmd.bg] == timing.t_rrd_l);
    assign bind_rrd_s[s] = is_act && (since_acts_q[0] == timing.t_rrd_s)
        && (since_group_act_q[cmd.bg] != since_acts_q[0]);
    assign bind_faw[s] = is_act && (since_acts_q[3] == timing.t_faw);
    assign bind_ras[s] = is_pre && (since_act_q[bank] == timing.t_ras);
  end

  cp_binding_t_rcd :
  cover property (@(posedge clk) disable iff (!rst_n) bind_rcd != '0);

  cp_binding_t_rp :
  cover property (@(posedge clk) disable iff (!rst_n) bind_rp != '0);

  cp_binding_t_ras :
  cover property (@(posedge clk) disable iff (!rst_n) bind_ras != '0);

  cp_binding_t_rc :
  cover property (@(posedge clk) disable iff (!rst_n) bind_rc != '0);

  cp_binding_t_ccd_s :
  cover property (@(posedge clk) disable iff (!rst_n) bind_ccd_s != '0);

  cp_binding_t_ccd_l :
  cover property (@(posedge clk) disable iff (!rst_n) bind_ccd_l != '0);

  cp_binding_t_rrd_s :
  cover property (@(posedge clk) disable iff (!rst_n) bind_rrd_s != '0);

  cp_binding_t_rrd_l :
  cover property (@(posedge clk) disable iff (!rst_n) bind_rrd_l != '0);

  cp_binding_t_faw :
  cover property (@(posedge clk) disable iff (!rst_n) bind_faw != '0);

  // QUEUES AND BUFFERS
  cp_read_queues_both_full :
  cover property (@(posedge clk) disable iff (!rst_n)
      (&rq_entry_valid_q[0]) && (&rq_entry_valid_q[1]));

  cp_read_queue_full_sc0 :
  cover property (@(posedge clk) disable iff (!rst_n) &rq_entry_valid_q[0]);

  cp_read_queue_full_sc1 :
  cover property (@(posedge clk) disable iff (!rst_n) &rq_entry_valid_q[1]);

  cp_return_buffer_full :
  cover property (@(posedge clk) disable iff (!rst_n) &rb_busy_q);

  cp_read_queue_one_left_sc0 :
  cover property (@(posedge clk) disable iff (!rst_n)
      $countones(rq_entry_valid_q[0]) == RQ_ENTRIES - 1);

  cp_read_queue_one_left_sc1 :
  cover property (@(posedge clk) disable iff (!rst_n)
      $countones(rq_entry_valid_q[1]) == RQ_ENTRIES - 1);

  cp_return_buffer_one_left :
  cover property (@(posedge clk) disable iff (!rst_n)
      $countones(rb_busy_q) == RB_ENTRIES - 1);

  cp_row_hit_cap_sc0 :
  cover property (@(posedge clk) disable iff (!rst_n) ds_capped[0] != '0);

  cp_row_hit_cap_sc1 :
  cover property (@(posedge clk) disable iff (!rst_n) ds_capped[1] != '0);

  // MAILBOX FIFOS
  // The cover points of generate copies are merged into one, so every tenant gets its own.
  logic [NUM_TENANTS-1:0] at_depth;

  for (genvar t = 0; t < NUM_TENANTS; t++) begin : g_tenant
    assign at_depth[t] = (regs_tenant_cfg[t].mbx_depth != '0)
        && (mbx_count_q[t] == regs_tenant_cfg[t].mbx_depth);
  end

  cp_mailbox_at_depth_t0 :
  cover property (@(posedge clk) disable iff (!rst_n) at_depth[0]);

  cp_mailbox_at_depth_t1 :
  cover property (@(posedge clk) disable iff (!rst_n) at_depth[1]);

  cp_mailbox_at_depth_t2 :
  cover property (@(posedge clk) disable iff (!rst_n) at_depth[2]);

  cp_mailbox_at_depth_t3 :
  cover property (@(posedge clk) disable iff (!rst_n) at_depth[3]);

  cp_mailbox_at_depth_t4 :
  cover property (@(posedge clk) disable iff (!rst_n) at_depth[4]);

  cp_mailbox_at_depth_t5 :
  cover property (@(posedge clk) disable iff (!rst_n) at_depth[5]);

  cp_mailbox_at_depth_t6 :
  cover property (@(posedge clk) disable iff (!rst_n) at_depth[6]);

  cp_mailbox_at_depth_t7 :
  cover property (@(posedge clk) disable iff (!rst_n) at_depth[7]);

  cp_mailbox_at_depth_t8 :
  cover property (@(posedge clk) disable iff (!rst_n) at_depth[8]);

  cp_mailbox_at_depth_t9 :
  cover property (@(posedge clk) disable iff (!rst_n) at_depth[9]);

  cp_mailbox_at_depth_t10 :
  cover property (@(posedge clk) disable iff (!rst_n) at_depth[10]);

  cp_mailbox_at_depth_t11 :
  cover property (@(posedge clk) disable iff (!rst_n) at_depth[11]);

  cp_mailbox_at_depth_t12 :
  cover property (@(posedge clk) disable iff (!rst_n) at_depth[12]);

  cp_mailbox_at_depth_t13 :
  cover property (@(posedge clk) disable iff (!rst_n) at_depth[13]);

  cp_mailbox_at_depth_t14 :
  cover property (@(posedge clk) disable iff (!rst_n) at_depth[14]);

  cp_mailbox_at_depth_t15 :
  cover property (@(posedge clk) disable iff (!rst_n) at_depth[15]);

  cp_mailbox_depth_zero :
  cover property (@(posedge clk) disable iff (!rst_n) mbx_wr_drop && (mbx_wr_depth == '0));

  // SLOT QUOTA, CREDITS AND EPOCH
  logic [NUM_TENANTS-1:0] quota_reached;

  for (genvar t = 0; t < NUM_TENANTS; t++) begin : g_quota
    assign quota_reached[t] = !slots_mbx_quota_ok[t] && (regs_tenant_cfg[t].slot_quota != '0);
  end

  cp_slot_quota_reached :
  cover property (@(posedge clk) disable iff (!rst_n) quota_reached != '0);

  logic [NUM_TENANTS-1:0][CREDIT_W-1:0] credits_q;
  logic [EPOCH_W-1:0] epoch_q;
  logic [NUM_TENANTS-1:0] credit_wrap;

  always_ff @(posedge clk) begin
    credits_q <= mbx_res_credits;
    epoch_q <= mbx_res_epoch;
  end

  for (genvar t = 0; t < NUM_TENANTS; t++) begin : g_credit
    assign credit_wrap[t] = (credits_q[t] == '1) && (mbx_res_credits[t] == '0);
  end

  cp_credit_wrap :
  cover property (@(posedge clk) disable iff (!rst_n) credit_wrap != '0);

  cp_epoch_wrap :
  cover property (@(posedge clk) disable iff (!rst_n)
      (epoch_q == '1) && (mbx_res_epoch == EPOCH_W'(1)));

  // ECC
  logic [2*BEATS_PER_CYCLE-1:0] corrected_beat;

  for (genvar p = 0; p < 2 * BEATS_PER_CYCLE; p++) begin : g_beat
    logic [NUM_SUBCH-1:0] hit;

    for (genvar s = 0; s < NUM_SUBCH; s++) begin : g_ecc_subch
      assign hit[s] = ecc_half_take[s] && (ecc_second_half_q[s] == (p >= BEATS_PER_CYCLE))
          && ecc_half_corr_q[s][p%BEATS_PER_CYCLE];
    end

    assign corrected_beat[p] = hit != '0;
  end

  cp_ecc_corrected_beat_0 :
  cover property (@(posedge clk) disable iff (!rst_n) corrected_beat[0]);

  cp_ecc_corrected_beat_1 :
  cover property (@(posedge clk) disable iff (!rst_n) corrected_beat[1]);

  cp_ecc_corrected_beat_2 :
  cover property (@(posedge clk) disable iff (!rst_n) corrected_beat[2]);

  cp_ecc_corrected_beat_3 :
  cover property (@(posedge clk) disable iff (!rst_n) corrected_beat[3]);

  cp_ecc_corrected_beat_4 :
  cover property (@(posedge clk) disable iff (!rst_n) corrected_beat[4]);

  cp_ecc_corrected_beat_5 :
  cover property (@(posedge clk) disable iff (!rst_n) corrected_beat[5]);

  cp_ecc_corrected_beat_6 :
  cover property (@(posedge clk) disable iff (!rst_n) corrected_beat[6]);

  cp_ecc_corrected_beat_7 :
  cover property (@(posedge clk) disable iff (!rst_n) corrected_beat[7]);

  cp_ecc_corrected_beat_8 :
  cover property (@(posedge clk) disable iff (!rst_n) corrected_beat[8]);

  cp_ecc_corrected_beat_9 :
  cover property (@(posedge clk) disable iff (!rst_n) corrected_beat[9]);

  cp_ecc_corrected_beat_10 :
  cover property (@(posedge clk) disable iff (!rst_n) corrected_beat[10]);

  cp_ecc_corrected_beat_11 :
  cover property (@(posedge clk) disable iff (!rst_n) corrected_beat[11]);

  cp_ecc_corrected_beat_12 :
  cover property (@(posedge clk) disable iff (!rst_n) corrected_beat[12]);

  cp_ecc_corrected_beat_13 :
  cover property (@(posedge clk) disable iff (!rst_n) corrected_beat[13]);

  cp_ecc_corrected_beat_14 :
  cover property (@(posedge clk) disable iff (!rst_n) corrected_beat[14]);

  cp_ecc_corrected_beat_15 :
  cover property (@(posedge clk) disable iff (!rst_n) corrected_beat[15]);

  logic ecc_poisoned;

  assign ecc_poisoned = rr_rd_valid && rd_rr_ready && reduce_meta.poison
      && (reduce_meta.cause == CAUSE_ECC);

  cp_ecc_uncorr_det_last_burst :
  cover property (@(posedge clk) disable iff (!rst_n)
      ecc_poisoned && reduce_meta.det && reduce_meta.end_mark);

  cp_ecc_uncorr_only_burst :
  cover property (@(posedge clk) disable iff (!rst_n)
      ecc_poisoned && (reduce_meta.row_bursts == ROW_BURSTS_W'(1)));

  // The only burst of a one-burst row is counted above, so these take longer rows only.
  cp_ecc_uncorr_param_burst_int8 :
  cover property (@(posedge clk) disable iff (!rst_n)
      ecc_poisoned && reduce_meta.param_burst && (reduce_meta.fmt == FMT_INT8)
      && (reduce_meta.row_bursts != ROW_BURSTS_W'(1)));

  cp_ecc_uncorr_param_burst_int4 :
  cover property (@(posedge clk) disable iff (!rst_n)
      ecc_poisoned && reduce_meta.param_burst && (reduce_meta.fmt == FMT_INT4)
      && (reduce_meta.row_bursts != ROW_BURSTS_W'(1)));

  // CHUNK READS AND CAUSES
  cp_chunk_read_not_complete :
  cover property (@(posedge clk) disable iff (!rst_n)
      ctl_rank_pkt_rd_valid && (ctl_rank_pkt_rd_req.kind == RD_CHUNK)
      && !rd_res_complete[ctl_rank_pkt_rd_req.rank_slot]);

  /* verilator lint_off UNUSEDSIGNAL */
  covergroup cg_rank_cause @(posedge clk iff (rst_n && rank_ctl_pkt_rsp_valid && rank_ctl_pkt_rsp_hdr.error));
    cause: coverpoint rank_ctl_pkt_rsp_hdr.cause {bins bounds = {CAUSE_BOUNDS}; bins owner = {CAUSE_OWNER}; bins ecc = {CAUSE_ECC}; bins abort = {CAUSE_ABORT};}
  endgroup

  /* verilator lint_on UNUSEDSIGNAL */

  cg_rank_cause cause_cover = new();

  cp_cause_protocol_counted :
  cover property (@(posedge clk) disable iff (!rst_n) mbx_regs_proto_err_valid);

  // DETERMINISTIC TERM FIFO
  // A slot's FIFO holds 1024/dim terms, so it is full when one more term of its dim would not fit.
  localparam int TermBytes = 1024;
  localparam int Dims = MAX_DIM / CHUNK_FP32;

  logic [RANK_SLOTS-1:0][DIM_W-1:0] det_dim_q;
  logic [Dims-1:0] term_full_dim;

  always_ff @(posedge clk) begin
    if (reduce_take && reduce_meta.det) det_dim_q[reduce_meta.rank_slot] <= reduce_meta.dim;
  end

  always_comb begin
    term_full_dim = '0;
    for (int s = 0; s < RANK_SLOTS; s++) begin
      int unsigned avail;
      int unsigned dim;
      avail = int'(rd_res_term_avail[s]);
      dim = int'(det_dim_q[s]);
      if (slots_state[s].active && slots_state[s].det && (avail != 0) && (dim >= CHUNK_FP32)
          && (dim <= MAX_DIM) && (dim % CHUNK_FP32 == 0) && (avail * dim <= TermBytes)
          && ((avail + 1) * dim > TermBytes)) begin
        term_full_dim[(dim>>4)-1] = 1'b1;
      end
    end
  end

  cp_term_fifo_full_dim16 :
  cover property (@(posedge clk) disable iff (!rst_n) term_full_dim[0]);

  cp_term_fifo_full_dim32 :
  cover property (@(posedge clk) disable iff (!rst_n) term_full_dim[1]);

  cp_term_fifo_full_dim48 :
  cover property (@(posedge clk) disable iff (!rst_n) term_full_dim[2]);

  cp_term_fifo_full_dim64 :
  cover property (@(posedge clk) disable iff (!rst_n) term_full_dim[3]);

  cp_term_fifo_full_dim80 :
  cover property (@(posedge clk) disable iff (!rst_n) term_full_dim[4]);

  cp_term_fifo_full_dim96 :
  cover property (@(posedge clk) disable iff (!rst_n) term_full_dim[5]);

  cp_term_fifo_full_dim112 :
  cover property (@(posedge clk) disable iff (!rst_n) term_full_dim[6]);

  cp_term_fifo_full_dim128 :
  cover property (@(posedge clk) disable iff (!rst_n) term_full_dim[7]);

  cp_term_fifo_full_dim144 :
  cover property (@(posedge clk) disable iff (!rst_n) term_full_dim[8]);

  cp_term_fifo_full_dim160 :
  cover property (@(posedge clk) disable iff (!rst_n) term_full_dim[9]);

  cp_term_fifo_full_dim176 :
  cover property (@(posedge clk) disable iff (!rst_n) term_full_dim[10]);

  cp_term_fifo_full_dim192 :
  cover property (@(posedge clk) disable iff (!rst_n) term_full_dim[11]);

  cp_term_fifo_full_dim208 :
  cover property (@(posedge clk) disable iff (!rst_n) term_full_dim[12]);

  cp_term_fifo_full_dim224 :
  cover property (@(posedge clk) disable iff (!rst_n) term_full_dim[13]);

  cp_term_fifo_full_dim240 :
  cover property (@(posedge clk) disable iff (!rst_n) term_full_dim[14]);

  cp_term_fifo_full_dim256 :
  cover property (@(posedge clk) disable iff (!rst_n) term_full_dim[15]);

  // TERM COUNT ZERO WITH THE SLOT OPEN
  // A slot drains when its term count falls to zero while it stays open and not aborted. The
  // point counts the first term after each drain, so that a drain at the bag's end does not
  // count.
  logic [RANK_SLOTS-1:0][TERM_COUNT_W-1:0] term_avail_q;
  logic [RANK_SLOTS-1:0] drained_q;
  logic [RANK_SLOTS-1:0] open_det;
  logic [RANK_SLOTS-1:0] term_after_zero;

  for (genvar s = 0; s < RANK_SLOTS; s++) begin : g_drain
    assign open_det[s] = slots_state[s].active && slots_state[s].det && !slots_state[s].aborted;
    assign term_after_zero[s] = drained_q[s] && open_det[s] && (rd_res_term_avail[s] != '0);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      term_avail_q <= '0;
      drained_q <= '0;
    end else begin
      term_avail_q <= rd_res_term_avail;
      for (int s = 0; s < RANK_SLOTS; s++) begin
        if (!open_det[s] || term_after_zero[s]) drained_q[s] <= 1'b0;
        else if ((term_avail_q[s] != '0) && (rd_res_term_avail[s] == '0)) drained_q[s] <= 1'b1;
      end
    end
  end

  cp_term_count_zero_open :
  cover property (@(posedge clk) disable iff (!rst_n) term_after_zero != '0);

  // ABORT AGAINST A CHUNK READ
  // Chunk reads of each slot that have been issued and not answered, answers being in order
  logic [RANK_SLOTS-1:0][3:0] chunk_reads_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chunk_reads_q <= '0;
    end else begin
      for (int s = 0; s < RANK_SLOTS; s++) begin
        logic issue;
        logic answer;
        issue = ctl_rank_pkt_rd_valid && (ctl_rank_pkt_rd_req.kind == RD_CHUNK)
            && (ctl_rank_pkt_rd_req.rank_slot == RSLOT_W'(s));
        answer = rank_ctl_pkt_rsp_valid && (rank_ctl_pkt_rsp_hdr.rank_slot == RSLOT_W'(s))
            && ((rank_ctl_pkt_rsp_hdr.rsp_type == RSP_CHUNK) || (rank_ctl_pkt_rsp_hdr.rsp_type == RSP_EMPTY));
        if (issue && !answer) chunk_reads_q[s] <= chunk_reads_q[s] + 4'd1;
        else if (answer && !issue && (chunk_reads_q[s] != '0)) chunk_reads_q[s] <= chunk_reads_q[s] - 4'd1;
      end
    end
  end

  // A read request of the same cycle is ordered ahead of the packet, so it counts as issued.
  logic abort_slot_now;
  logic abort_slot_read_now;

  assign abort_slot_now = ctl_rank_pkt_wr_valid && (ctl_rank_pkt_wr_hdr.pkt_type == PKT_ABORT_SLOT);
  assign abort_slot_read_now = ctl_rank_pkt_rd_valid && (ctl_rank_pkt_rd_req.kind == RD_CHUNK)
      && (ctl_rank_pkt_rd_req.rank_slot == ctl_rank_pkt_wr_hdr.rank_slot);

  cp_abort_slot_chunk_read_issued :
  cover property (@(posedge clk) disable iff (!rst_n)
      abort_slot_now && ((chunk_reads_q[ctl_rank_pkt_wr_hdr.rank_slot] != '0) || abort_slot_read_now));

  // SAME ROW FOR TWO TENANTS
  // Each read queue request is looked up by its DRAM location in a direct-mapped table of the
  // last tenant to read there, and a location read before for another tenant hits. The tenant
  // is the owner of the request's slot.
  localparam int PlaceW = 1 + BG_W + BANK_W + DRAM_COL_W;

  typedef struct packed {
    logic valid;
    logic [DRAM_ROW_W-1:0] row;
    logic [TENANT_W-1:0] tenant;
  } row_owner_t;

  logic [NUM_SUBCH-1:0] shared_row;
  row_owner_t [2**PlaceW-1:0] row_owner_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shared_row <= '0;
      for (int p = 0; p < 2 ** PlaceW; p++) row_owner_q[p].valid <= 1'b0;
    end else begin
      for (int s = 0; s < NUM_SUBCH; s++) begin
        logic [PlaceW-1:0] place;
        row_owner_t owner;
        logic [TENANT_W-1:0] tenant;
        place = {s[0], ag_ds_req[s].bg, ag_ds_req[s].bank, ag_ds_req[s].col};
        owner = row_owner_q[place];
        tenant = slots_state[ag_ds_req[s].rank_slot].tenant;
        shared_row[s] <= ag_ds_req_valid[s] && owner.valid && (owner.row == ag_ds_req[s].row)
            && (owner.tenant != tenant);
        if (ag_ds_req_valid[s]) row_owner_q[place] <= '{valid: 1'b1, row: ag_ds_req[s].row, tenant: tenant};
      end
    end
  end

  cp_same_row_two_tenants :
  cover property (@(posedge clk) disable iff (!rst_n) shared_row != '0);

  // SPECIAL FP VALUES
  // Element inputs are classed as they enter the reduction, from the row data for the FP
  // formats and from the scale and bias for the INT formats. An FP16 subnormal scale or bias
  // of an INT4 row arrives as an FP32 below 2^-14.
  typedef struct packed {
    logic pos_zero;
    logic neg_zero;
    logic subnormal;
    logic inf;
    logic nan;
  } fp_class_t;

  function automatic fp_class_t class32(logic [31:0] value);
    fp_class_t c;
    c.pos_zero = value == 32'h0000_0000;
    c.neg_zero = value == 32'h8000_0000;
    c.subnormal = (value[30:23] == '0) && (value[22:0] != '0);
    c.inf = (value[30:23] == '1) && (value[22:0] == '0);
    c.nan = (value[30:23] == '1) && (value[22:0] != '0);
    return c;
  endfunction

  function automatic fp_class_t class16(logic [15:0] value, logic brain);
    fp_class_t c;
    logic [7:0] exponent;
    logic [9:0] mantissa;
    logic all_ones;
    exponent = brain ? value[14:7] : {3'b000, value[14:10]};
    mantissa = brain ? {3'b000, value[6:0]} : value[9:0];
    all_ones = brain ? (value[14:7] == '1) : (value[14:10] == '1);
    c.pos_zero = value == 16'h0000;
    c.neg_zero = value == 16'h8000;
    c.subnormal = (exponent == '0) && (mantissa != '0);
    c.inf = all_ones && (mantissa == '0);
    c.nan = all_ones && (mantissa != '0);
    return c;
  endfunction

  function automatic fp_class_t class_param(logic [31:0] value, logic half);
    fp_class_t c;
    c = class32(value);
    if (half) c.subnormal = (value[30:0] != '0) && (value[30:23] < 8'd113);
    return c;
  endfunction

  fp_class_t [4:0] in_class;
  logic in_special;  // an infinity or NaN among the inputs, weight included

  always_comb begin
    fp_class_t c;
    int unsigned first;
    in_class = '0;
    c = '0;
    first = 0;
    if (reduce_take && !reduce_meta.poison) begin
      case (reduce_meta.fmt)
        FMT_FP32: begin
          first = int'(reduce_meta.burst_idx) * 16;
          for (int k = 0; k < 16; k++) begin
            if (first + k < int'(reduce_meta.dim)) c = c | class32(rr_rd_burst.data[32*k+:32]);
          end
        end
        FMT_FP16, FMT_BF16: begin
          first = int'(reduce_meta.burst_idx) * 32;
          for (int k = 0; k < 32; k++) begin
            if (first + k < int'(reduce_meta.dim))
              c = c | class16(rr_rd_burst.data[16*k+:16], reduce_meta.fmt == FMT_BF16);
          end
        end
        FMT_INT8, FMT_INT4: begin
          c = class_param(rr_rd_burst.scale, reduce_meta.fmt == FMT_INT4)
              | class_param(rr_rd_burst.bias, reduce_meta.fmt == FMT_INT4);
        end
        default: ;
      endcase
      case (reduce_meta.fmt)
        FMT_FP32: in_class[0] = c;
        FMT_FP16: in_class[1] = c;
        FMT_BF16: in_class[2] = c;
        FMT_INT8: in_class[3] = c;
        FMT_INT4: in_class[4] = c;
        default: ;
      endcase
    end
  end

  always_comb begin
    in_special = 1'b0;
    for (int f = 0; f < 5; f++) if (in_class[f].inf || in_class[f].nan) in_special = 1'b1;
    if (reduce_take && !reduce_meta.poison && reduce_meta.weighted && (reduce_meta.weight[30:23] == '1))
      in_special = 1'b1;
  end

  // A result overflows when a chunk holds an infinity while no input of its slot was an
  // infinity or NaN since the slot became active. The flag is cleared only when the slot is
  // opened again, because the read of a last chunk can free the slot before its response.
  fmt_e [RANK_SLOTS-1:0] slot_fmt_q;
  logic [RANK_SLOTS-1:0] slot_special_q;
  logic [RANK_SLOTS-1:0] slot_active_q;
  logic [4:0] overflow;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_special_q <= '0;
      slot_active_q <= '0;
    end else begin
      for (int s = 0; s < RANK_SLOTS; s++) begin
        slot_active_q[s] <= slots_state[s].active;
        if (in_special && (reduce_meta.rank_slot == RSLOT_W'(s))) slot_special_q[s] <= 1'b1;
        else if (slots_state[s].active && !slot_active_q[s]) slot_special_q[s] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (reduce_take) slot_fmt_q[reduce_meta.rank_slot] <= reduce_meta.fmt;
  end

  always_comb begin
    logic inf_seen;
    /* verilator lint_off UNUSEDSIGNAL */
    rsp_hdr_t hdr;
    /* verilator lint_on UNUSEDSIGNAL */
    hdr = rank_ctl_pkt_rsp_hdr;
    inf_seen = 1'b0;
    for (int k = 0; k < CHUNK_FP32; k++) begin
      if ((rank_ctl_pkt_rsp_payload[32*k+23+:8] == '1) && (rank_ctl_pkt_rsp_payload[32*k+:23] == '0))
        inf_seen = 1'b1;
    end
    overflow = '0;
    if (rank_ctl_pkt_rsp_valid && (hdr.rsp_type == RSP_CHUNK) && !hdr.error && inf_seen
        && !slot_special_q[hdr.rank_slot]) begin
      case (slot_fmt_q[hdr.rank_slot])
        FMT_FP32: overflow[0] = 1'b1;
        FMT_FP16: overflow[1] = 1'b1;
        FMT_BF16: overflow[2] = 1'b1;
        FMT_INT8: overflow[3] = 1'b1;
        FMT_INT4: overflow[4] = 1'b1;
        default: ;
      endcase
    end
  end

  cp_fp_pos_zero_fp32 :
  cover property (@(posedge clk) disable iff (!rst_n) in_class[0].pos_zero);

  cp_fp_neg_zero_fp32 :
  cover property (@(posedge clk) disable iff (!rst_n) in_class[0].neg_zero);

  cp_fp_subnormal_fp32 :
  cover property (@(posedge clk) disable iff (!rst_n) in_class[0].subnormal);

  cp_fp_inf_fp32 :
  cover property (@(posedge clk) disable iff (!rst_n) in_class[0].inf);

  cp_fp_nan_fp32 :
  cover property (@(posedge clk) disable iff (!rst_n) in_class[0].nan);

  cp_fp_overflow_fp32 :
  cover property (@(posedge clk) disable iff (!rst_n) overflow[0]);

  cp_fp_pos_zero_fp16 :
  cover property (@(posedge clk) disable iff (!rst_n) in_class[1].pos_zero);

  cp_fp_neg_zero_fp16 :
  cover property (@(posedge clk) disable iff (!rst_n) in_class[1].neg_zero);

  cp_fp_subnormal_fp16 :
  cover property (@(posedge clk) disable iff (!rst_n) in_class[1].subnormal);

  cp_fp_inf_fp16 :
  cover property (@(posedge clk) disable iff (!rst_n) in_class[1].inf);

  cp_fp_nan_fp16 :
  cover property (@(posedge clk) disable iff (!rst_n) in_class[1].nan);

  cp_fp_overflow_fp16 :
  cover property (@(posedge clk) disable iff (!rst_n) overflow[1]);

  cp_fp_pos_zero_bf16 :
  cover property (@(posedge clk) disable iff (!rst_n) in_class[2].pos_zero);

  cp_fp_neg_zero_bf16 :
  cover property (@(posedge clk) disable iff (!rst_n) in_class[2].neg_zero);

  cp_fp_subnormal_bf16 :
  cover property (@(posedge clk) disable iff (!rst_n) in_class[2].subnormal);

  cp_fp_inf_bf16 :
  cover property (@(posedge clk) disable iff (!rst_n) in_class[2].inf);

  cp_fp_nan_bf16 :
  cover property (@(posedge clk) disable iff (!rst_n) in_class[2].nan);

  cp_fp_overflow_bf16 :
  cover property (@(posedge clk) disable iff (!rst_n) overflow[2]);

  cp_fp_pos_zero_int8 :
  cover property (@(posedge clk) disable iff (!rst_n) in_class[3].pos_zero);

  cp_fp_neg_zero_int8 :
  cover property (@(posedge clk) disable iff (!rst_n) in_class[3].neg_zero);

  cp_fp_subnormal_int8 :
  cover property (@(posedge clk) disable iff (!rst_n) in_class[3].subnormal);

  cp_fp_inf_int8 :
  cover property (@(posedge clk) disable iff (!rst_n) in_class[3].inf);

  cp_fp_nan_int8 :
  cover property (@(posedge clk) disable iff (!rst_n) in_class[3].nan);

  cp_fp_overflow_int8 :
  cover property (@(posedge clk) disable iff (!rst_n) overflow[3]);

  cp_fp_pos_zero_int4 :
  cover property (@(posedge clk) disable iff (!rst_n) in_class[4].pos_zero);

  cp_fp_neg_zero_int4 :
  cover property (@(posedge clk) disable iff (!rst_n) in_class[4].neg_zero);

  cp_fp_subnormal_int4 :
  cover property (@(posedge clk) disable iff (!rst_n) in_class[4].subnormal);

  cp_fp_inf_int4 :
  cover property (@(posedge clk) disable iff (!rst_n) in_class[4].inf);

  cp_fp_nan_int4 :
  cover property (@(posedge clk) disable iff (!rst_n) in_class[4].nan);

  cp_fp_overflow_int4 :
  cover property (@(posedge clk) disable iff (!rst_n) overflow[4]);

endmodule
