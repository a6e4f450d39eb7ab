// Return buffer entry state, free list, INT parameter capture and release order.
module cnmp_rank_rr_release
  import cnmp_pkg::*;
#(
    localparam int EccCountWidth = $clog2(2 * BEATS_PER_CYCLE + 1),
    localparam int ParamWidth = 2 * FP32_W
) (
    input logic clk,
    input logic rst_n,

    // Allocation
    output logic                    rr_ag_free_valid,
    output logic     [RB_IDX_W-1:0] rr_ag_free_idx,
    input  logic                    ag_rr_alloc_valid,
    input  rb_meta_t                ag_rr_alloc_meta,

    // Fill from the write port
    input logic                     wr_rel_fill_valid,
    input logic [     RB_IDX_W-1:0] wr_rel_fill_idx,
    input logic [EccCountWidth-1:0] wr_rel_fill_corr_count,
    input logic                     wr_rel_fill_uncorr,
    input logic [   ParamWidth-1:0] wr_rel_fill_param,       // last 8 bytes of the burst

    // Queued bursts of aborted slots dropped before their RD
    input logic [NUM_SUBCH-1:0]               ds_rel_discard_valid,
    input logic [NUM_SUBCH-1:0][RB_IDX_W-1:0] ds_rel_discard_idx,

    // Return buffer read
    output logic                 rel_rb_rd_valid,
    output logic [ RB_IDX_W-1:0] rel_rb_rd_idx,
    input  logic [PAYLOAD_W-1:0] rb_rel_rd_data,

    // Release to the reduction
    output logic      rr_rd_valid,
    output rr_burst_t rr_rd_burst,
    input  logic      rd_rr_ready,

    output logic [1:0] rr_sched_rb_free,

    // ECC counters
    output logic                     rr_regs_ecc_corr_valid,
    output logic [     TENANT_W-1:0] rr_regs_ecc_corr_tenant,
    output logic [EccCountWidth-1:0] rr_regs_ecc_corr_count,
    output logic                     rr_regs_ecc_uncorr_valid,
    output logic [     TENANT_W-1:0] rr_regs_ecc_uncorr_tenant
);

  localparam int OutDepth = 3;  // one in the RAM read, two to cover a stalled consumer
  localparam int OutCountWidth = $clog2(OutDepth + 1);
  localparam int BurstWidth = $bits(rr_burst_t);

  function automatic logic is_int_fmt(input fmt_e fmt);
    return (fmt == FMT_INT8) || (fmt == FMT_INT4);
  endfunction

  // ENTRY STATE
  logic [RB_ENTRIES-1:0] busy_q;
  logic [RB_ENTRIES-1:0] filled_q;
  logic [RB_ENTRIES-1:0] picked_q;
  logic [RB_ENTRIES-1:0] ecc_poison_q;
  logic [RB_ENTRIES-1:0] dropped_q;  // discarded from its read queue, no data
  logic [RB_ENTRIES-1:0] param_ready_q;
  logic [RB_ENTRIES-1:0] det_head_q;  // head of its slot's deterministic order
  rb_meta_t [RB_ENTRIES-1:0] meta_q;
  logic [RB_ENTRIES-1:0][RB_IDX_W-1:0] next_q;  // next entry of the same deterministic slot
  logic [RB_ENTRIES-1:0][FP32_W-1:0] param_scale_q;
  logic [RB_ENTRIES-1:0][FP32_W-1:0] param_bias_q;
  logic [RB_ENTRIES-1:0][ROW_BURSTS_W-1:0] param_count_q;  // bursts of the row handed over
  logic [RB_ENTRIES-1:0] needs_param;
  logic [RB_ENTRIES-1:0] is_det;

  always_comb begin
    for (int entry = 0; entry < RB_ENTRIES; entry++) begin
      needs_param[entry] = is_int_fmt(meta_q[entry].fmt) && !meta_q[entry].marker &&
          !meta_q[entry].param_burst;
      is_det[entry] = meta_q[entry].det;
    end
  end

  // DETERMINISTIC ORDER
  logic [RANK_SLOTS-1:0] det_valid_q;
  logic [RANK_SLOTS-1:0][RB_IDX_W-1:0] det_tail_q;

  // ALLOCATION
  logic free_valid_q;
  logic [RB_IDX_W-1:0] free_idx_q;
  logic alloc;
  logic [RB_IDX_W-1:0] alloc_idx;
  rb_meta_t alloc_meta;

  assign alloc = ag_rr_alloc_valid;
  assign alloc_idx = free_idx_q;
  assign alloc_meta = ag_rr_alloc_meta;
  assign rr_ag_free_valid = free_valid_q;
  assign rr_ag_free_idx = free_idx_q;

  // PICK
  logic [RB_ENTRIES-1:0] eligible;
  logic [OutCountWidth-1:0] out_count;
  logic pick_valid_q;
  logic [RB_IDX_W-1:0] pick_idx_q;
  logic room;
  logic grant_valid;
  logic [RB_IDX_W-1:0] grant_idx;
  logic pick;

  // Grant vector is not needed next to the index.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [RB_ENTRIES-1:0] grant_onehot;
  /* verilator lint_on UNUSEDSIGNAL */

  assign eligible = busy_q & filled_q & ~picked_q & (param_ready_q | ~needs_param)
      & (det_head_q | ~is_det);
  assign room = ((OutCountWidth + 1)'(out_count) + (OutCountWidth + 1)'(pick_valid_q))
      < (OutCountWidth + 1)'(OutDepth);

  cnmp_arb_rr #(
      .N(RB_ENTRIES)
  ) u_pick_arb (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_req       (eligible),
      .in_advance   (room),
      .out_grant    (grant_onehot),
      .out_grant_idx(grant_idx),
      .out_valid    (grant_valid)
  );

  assign pick = grant_valid && room;
  assign rel_rb_rd_valid = pick;
  assign rel_rb_rd_idx = grant_idx;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_valid_q <= 1'b0;
    end else begin
      pick_valid_q <= pick;
    end
  end

  always_ff @(posedge clk) begin
    if (pick) begin
      pick_idx_q <= grant_idx;
    end
  end

  // HANDOVER
  rb_meta_t pick_meta;
  logic [RB_IDX_W-1:0] param_entry;
  logic int_burst;
  logic [ROW_BURSTS_W-1:0] param_count_next;
  logic free_pick;
  logic free_param;
  logic det_release;
  logic [RSLOT_W-1:0] det_release_slot;
  logic det_release_last;
  rr_burst_t out_burst;

  assign pick_meta = meta_q[pick_idx_q];
  assign param_entry = pick_meta.param_burst ? pick_idx_q : pick_meta.param_idx;
  assign int_burst = is_int_fmt(pick_meta.fmt) && !pick_meta.marker;
  assign param_count_next = param_count_q[param_entry] + ROW_BURSTS_W'(1);
  assign free_pick = pick_valid_q && !pick_meta.param_burst;
  assign free_param = pick_valid_q && int_burst
      && (param_count_next == meta_q[param_entry].row_bursts);
  assign det_release = pick_valid_q && pick_meta.det;
  assign det_release_slot = pick_meta.rank_slot;
  assign det_release_last = det_tail_q[det_release_slot] == pick_idx_q;

  // A dropped burst leaves as an abort-poisoned marker, so its slot still counts it.
  always_comb begin
    out_burst = '0;
    out_burst.meta = pick_meta;
    out_burst.meta.poison = pick_meta.poison || ecc_poison_q[pick_idx_q] || dropped_q[pick_idx_q];
    out_burst.meta.marker = pick_meta.marker || dropped_q[pick_idx_q];
    if (!pick_meta.poison) begin
      if (dropped_q[pick_idx_q]) begin
        out_burst.meta.cause = CAUSE_ABORT;
      end else if (ecc_poison_q[pick_idx_q]) begin
        out_burst.meta.cause = CAUSE_ECC;
      end
    end
    if (int_burst) begin
      out_burst.scale = param_scale_q[param_entry];
      out_burst.bias  = param_bias_q[param_entry];
    end
    if (!out_burst.meta.marker) begin
      out_burst.data = rb_rel_rd_data;
    end
  end

  // The room check keeps the FIFO from ever refusing a handover.
  /* verilator lint_off UNUSEDSIGNAL */
  logic out_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  cnmp_fifo_flop #(
      .WIDTH(BurstWidth),
      .DEPTH(OutDepth)
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (pick_valid_q),
      .in_ready (out_in_ready),
      .in_data  (out_burst),
      .out_valid(rr_rd_valid),
      .out_ready(rd_rr_ready),
      .out_data (rr_rd_burst),
      .out_count(out_count)
  );

  // DETERMINISTIC LIST UPDATE
  logic alloc_det;
  logic alloc_chain;
  logic [RSLOT_W-1:0] alloc_slot;

  assign alloc_det = alloc && alloc_meta.det;
  assign alloc_slot = alloc_meta.rank_slot;
  assign alloc_chain = det_valid_q[alloc_slot]
      && !(det_release && det_release_slot == alloc_slot && det_release_last);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      det_valid_q <= '0;
      det_tail_q  <= '0;
    end else begin
      if (det_release && det_release_last) begin
        det_valid_q[det_release_slot] <= 1'b0;
      end
      if (alloc_det) begin
        det_valid_q[alloc_slot] <= 1'b1;
        det_tail_q[alloc_slot]  <= alloc_idx;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (alloc_det && alloc_chain) begin
      next_q[det_tail_q[alloc_slot]] <= alloc_idx;
    end
  end

  // FILL AND PARAMETER CAPTURE
  logic fill_param;
  logic [FP32_W-1:0] fill_scale;
  logic [FP32_W-1:0] fill_bias;
  logic [FP32_W-1:0] fill_scale_half;
  logic [FP32_W-1:0] fill_bias_half;
  fmt_e fill_fmt;
  logic [TENANT_W-1:0] fill_tenant;

  assign fill_fmt = meta_q[wr_rel_fill_idx].fmt;
  assign fill_tenant = meta_q[wr_rel_fill_idx].tenant;
  assign fill_param = wr_rel_fill_valid && meta_q[wr_rel_fill_idx].param_burst;

  // INT8 keeps FP32 scale and bias at row bytes R-8 and R-4, INT4 FP16 ones at R-4 and R-2.
  cnmp_fp16_to_fp32 u_scale_cvt (
      .in_value (wr_rel_fill_param[FP32_W+:16]),
      .out_value(fill_scale_half)
  );

  cnmp_fp16_to_fp32 u_bias_cvt (
      .in_value (wr_rel_fill_param[FP32_W+16+:16]),
      .out_value(fill_bias_half)
  );

  assign fill_scale = (fill_fmt == FMT_INT4) ? fill_scale_half : wr_rel_fill_param[0+:FP32_W];
  assign fill_bias  = (fill_fmt == FMT_INT4) ? fill_bias_half : wr_rel_fill_param[FP32_W+:FP32_W];

  always_ff @(posedge clk) begin
    if (fill_param) begin
      param_scale_q[wr_rel_fill_idx] <= fill_scale;
      param_bias_q[wr_rel_fill_idx]  <= fill_bias;
    end
  end

  // PARAMETER ARRIVAL
  // A parameter burst is there once it is written or dropped. A dropped one leaves its row's
  // data bursts with stale scale and bias, which is harmless because the slot is aborted.
  localparam int ParamSources = NUM_SUBCH + 1;

  logic [ParamSources-1:0] param_src_valid;
  logic [ParamSources-1:0][RB_IDX_W-1:0] param_src_idx;

  always_comb begin
    param_src_valid[0] = fill_param;
    param_src_idx[0]   = wr_rel_fill_idx;
    for (int subch = 0; subch < NUM_SUBCH; subch++) begin
      param_src_valid[subch+1] = ds_rel_discard_valid[subch]
          && meta_q[ds_rel_discard_idx[subch]].param_burst;
      param_src_idx[subch+1] = ds_rel_discard_idx[subch];
    end
  end

  // ENTRY FLAGS
  logic alloc_param_ready;

  always_comb begin
    alloc_param_ready = filled_q[alloc_meta.param_idx];
    for (int src = 0; src < ParamSources; src++) begin
      if (param_src_valid[src] && param_src_idx[src] == alloc_meta.param_idx) begin
        alloc_param_ready = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= '0;
      filled_q <= '0;
      picked_q <= '0;
      ecc_poison_q <= '0;
      dropped_q <= '0;
      param_ready_q <= '0;
      det_head_q <= '0;
      param_count_q <= '0;
    end else begin
      for (int src = 0; src < ParamSources; src++) begin
        for (int entry = 0; entry < RB_ENTRIES; entry++) begin
          if (param_src_valid[src] && needs_param[entry]
              && meta_q[entry].param_idx == param_src_idx[src]) begin
            param_ready_q[entry] <= 1'b1;
          end
        end
      end
      if (wr_rel_fill_valid) begin
        filled_q[wr_rel_fill_idx] <= 1'b1;
        ecc_poison_q[wr_rel_fill_idx] <= wr_rel_fill_uncorr;
      end
      for (int subch = 0; subch < NUM_SUBCH; subch++) begin
        if (ds_rel_discard_valid[subch]) begin
          filled_q[ds_rel_discard_idx[subch]]  <= 1'b1;
          dropped_q[ds_rel_discard_idx[subch]] <= 1'b1;
        end
      end
      if (pick) begin
        picked_q[grant_idx] <= 1'b1;
      end
      if (int_burst && pick_valid_q && !free_param) begin
        param_count_q[param_entry] <= param_count_next;
      end
      if (det_release) begin
        det_head_q[pick_idx_q] <= 1'b0;
        if (!det_release_last) begin
          det_head_q[next_q[pick_idx_q]] <= 1'b1;
        end
      end
      if (free_pick) begin
        busy_q[pick_idx_q] <= 1'b0;
      end
      if (free_param) begin
        busy_q[param_entry] <= 1'b0;
      end
      if (alloc) begin
        busy_q[alloc_idx] <= 1'b1;
        filled_q[alloc_idx] <= alloc_meta.marker;
        picked_q[alloc_idx] <= 1'b0;
        ecc_poison_q[alloc_idx] <= 1'b0;
        dropped_q[alloc_idx] <= 1'b0;
        param_ready_q[alloc_idx] <= alloc_param_ready;
        det_head_q[alloc_idx] <= alloc_det && !alloc_chain;
        param_count_q[alloc_idx] <= '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (alloc) begin
      meta_q[alloc_idx] <= alloc_meta;
    end
  end

  // FREE LIST
  logic [RB_ENTRIES-1:0] busy_next;
  logic [RB_IDX_W-1:0] free_idx_next;
  logic free_valid_next;

  always_comb begin
    busy_next = busy_q;
    if (free_pick) begin
      busy_next[pick_idx_q] = 1'b0;
    end
    if (free_param) begin
      busy_next[param_entry] = 1'b0;
    end
    if (alloc) begin
      busy_next[alloc_idx] = 1'b1;
    end
  end

  cnmp_prio_enc #(
      .N(RB_ENTRIES)
  ) u_free_enc (
      .in_req   (~busy_next),
      .out_idx  (free_idx_next),
      .out_valid(free_valid_next)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_valid_q <= 1'b0;
      free_idx_q <= '0;
      rr_sched_rb_free <= '0;
    end else begin
      free_valid_q <= free_valid_next;
      free_idx_q <= free_idx_next;
      rr_sched_rb_free <= 2'(free_pick) + 2'(free_param);
    end
  end

  // ECC COUNTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rr_regs_ecc_corr_valid <= 1'b0;
      rr_regs_ecc_corr_tenant <= '0;
      rr_regs_ecc_corr_count <= '0;
      rr_regs_ecc_uncorr_valid <= 1'b0;
      rr_regs_ecc_uncorr_tenant <= '0;
    end else begin
      rr_regs_ecc_corr_valid   <= wr_rel_fill_valid && (wr_rel_fill_corr_count != '0);
      rr_regs_ecc_uncorr_valid <= wr_rel_fill_valid && wr_rel_fill_uncorr;
      if (wr_rel_fill_valid) begin
        rr_regs_ecc_corr_tenant <= fill_tenant;
        rr_regs_ecc_corr_count <= wr_rel_fill_corr_count;
        rr_regs_ecc_uncorr_tenant <= fill_tenant;
      end
    end
  end

endmodule
