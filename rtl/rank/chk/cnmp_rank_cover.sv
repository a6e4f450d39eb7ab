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
    input logic [RANK_SLOTS-1:0] rd_res_complete,
    input logic        rank_ctl_pkt_rsp_valid,
    input rsp_hdr_t    rank_ctl_pkt_rsp_hdr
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

endmodule
