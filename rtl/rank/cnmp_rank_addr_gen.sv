// Rank address generator: table check, burst split and return buffer allocation.
module cnmp_rank_addr_gen
  import cnmp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // CONFIGURATION
    // Only the address map is used here.
    /* verilator lint_off UNUSEDSIGNAL */
    input rank_cfg_t                    regs_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input rank_table_t [NUM_TABLES-1:0] regs_tables,

    // ROW STREAM
    input  logic     mbx_ag_row_valid,
    input  row_req_t mbx_ag_row,
    output logic     ag_mbx_row_ready,

    // UNUSED RESERVATIONS
    output logic        ag_sched_ret_valid,
    output credit_ret_t ag_sched_ret,

    // REFUSED ROWS
    output logic                ag_regs_bounds_err_valid,
    output logic [TENANT_W-1:0] ag_regs_bounds_err_tenant,

    // RETURN BUFFER AND SLOT ALLOCATION
    input  logic                    rr_ag_free_valid,
    input  logic     [RB_IDX_W-1:0] rr_ag_free_idx,
    output logic                    ag_rr_alloc_valid,
    output rb_meta_t                ag_rr_alloc_meta,
    output logic                    ag_rd_slot_alloc_valid,
    output logic     [ RSLOT_W-1:0] ag_rd_slot_alloc_slot,
    output logic                    ag_res_abort_end_valid,
    output logic     [ RSLOT_W-1:0] ag_res_abort_end_slot,

    // READ QUEUES
    output logic    [NUM_SUBCH-1:0] ag_ds_req_valid,
    output rq_req_t [NUM_SUBCH-1:0] ag_ds_req
);

  localparam int MaxRowBursts = 16;
  localparam logic [2:0] ResetColBits = 3'd5;

  // Row after the table check, as the splitter takes it.
  typedef struct packed {
    logic [TENANT_W-1:0] tenant;
    logic [RSLOT_W-1:0] rank_slot;
    logic [COPY_W-1:0] copy;
    logic [FP32_W-1:0] weight;
    logic weighted;
    logic det;
    logic end_mark;
    logic marker;  // one allocation without a read
    logic abort_end;  // end marker of an aborted slot
    logic poison;
    logic [CAUSE_W-1:0] cause;
    logic refused;  // failed the owner or bounds check
    logic int_row;  // parameter burst goes first
    fmt_e fmt;
    logic [DIM_W-1:0] dim;
    logic [ROW_BURSTS_W-1:0] row_bursts;
  } split_row_t;

  // LOCAL CONFIGURATION
  logic [2:0] col_bits_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      col_bits_q <= ResetColBits;
    end else begin
      col_bits_q <= regs_cfg.col_bits;
    end
  end

  // PIPELINE CONTROL
  logic s1_valid_q;
  logic s2_valid_q;
  logic s3_valid_q;
  logic s4_valid_q;
  logic split_valid_q;
  logic split_take;
  logic s4_free;
  logic s3_free;
  logic s2_free;
  logic s1_free;
  logic emit;
  logic split_last;

  assign s4_free = !s4_valid_q || split_take;
  assign s3_free = !s3_valid_q || s4_free;
  assign s2_free = !s2_valid_q || s3_free;
  assign s1_free = !s1_valid_q || s2_free;
  assign ag_mbx_row_ready = s1_free;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
      s4_valid_q <= 1'b0;
    end else begin
      if (s1_free) s1_valid_q <= mbx_ag_row_valid;
      if (s2_free) s2_valid_q <= s1_valid_q;
      if (s3_free) s3_valid_q <= s2_valid_q;
      if (s4_free) s4_valid_q <= s3_valid_q;
    end
  end

  // STAGE 1 ROW REGISTER
  row_req_t row_s1_q;

  always_ff @(posedge clk) begin
    if (s1_free && mbx_ag_row_valid) row_s1_q <= mbx_ag_row;
  end

  // STAGE 2 TABLE LOOKUP
  /* verilator lint_off UNUSEDSIGNAL */
  row_req_t row_s2_q;  // table id is spent by the lookup
  /* verilator lint_on UNUSEDSIGNAL */
  rank_table_t table_s2_q;

  always_ff @(posedge clk) begin
    if (s2_free && s1_valid_q) begin
      row_s2_q   <= row_s1_q;
      table_s2_q <= regs_tables[row_s1_q.table_id];
    end
  end

  // STAGE 3 CHECKS AND ROW OFFSET
  logic owner_ok_s2;
  logic shape_ok_s2;
  logic bounds_ok_s2;
  logic [BURST_ADDR_W-1:0] offset_s2;
  split_row_t split_s2;
  split_row_t split_s3_q;
  logic [BURST_ADDR_W-1:0] offset_s3_q;
  logic [BURST_ADDR_W-1:0] base_s3_q;

  assign owner_ok_s2 = table_s2_q.valid && (table_s2_q.owner == row_s2_q.tenant);
  assign shape_ok_s2 = (table_s2_q.row_bursts != '0)
      && (table_s2_q.row_bursts <= ROW_BURSTS_W'(MaxRowBursts));
  assign bounds_ok_s2 = row_s2_q.local_row < table_s2_q.rows;
  assign offset_s2 = BURST_ADDR_W'(row_s2_q.local_row[BURST_ADDR_W-1:0] * table_s2_q.row_bursts);

  always_comb begin
    split_s2.tenant = row_s2_q.tenant;
    split_s2.rank_slot = row_s2_q.rank_slot;
    split_s2.copy = row_s2_q.copy;
    split_s2.weight = row_s2_q.weight;
    split_s2.weighted = row_s2_q.weighted;
    split_s2.det = row_s2_q.det;
    split_s2.end_mark = row_s2_q.end_mark;
    split_s2.abort_end = row_s2_q.marker && row_s2_q.abort_end;
    split_s2.fmt = table_s2_q.fmt;
    split_s2.dim = table_s2_q.dim;
    split_s2.row_bursts = table_s2_q.row_bursts;
    split_s2.refused = !row_s2_q.marker && !(owner_ok_s2 && shape_ok_s2 && bounds_ok_s2);
    split_s2.marker = row_s2_q.marker || split_s2.refused;
    split_s2.int_row = !split_s2.marker
        && ((table_s2_q.fmt == FMT_INT8) || (table_s2_q.fmt == FMT_INT4));
    split_s2.poison = split_s2.refused || row_s2_q.abort_bag;
    if (row_s2_q.marker) begin
      split_s2.cause = row_s2_q.abort_bag ? CAUSE_ABORT : CAUSE_NONE;
    end else if (!(owner_ok_s2 && shape_ok_s2)) begin
      split_s2.cause = CAUSE_OWNER;
    end else if (!bounds_ok_s2) begin
      split_s2.cause = CAUSE_BOUNDS;
    end else begin
      split_s2.cause = row_s2_q.abort_bag ? CAUSE_ABORT : CAUSE_NONE;
    end
  end

  always_ff @(posedge clk) begin
    if (s3_free && s2_valid_q) begin
      split_s3_q  <= split_s2;
      offset_s3_q <= offset_s2;
      base_s3_q   <= table_s2_q.base;
    end
  end

  // STAGE 4 FIRST AND LAST BURST ADDRESS
  split_row_t split_s4_q;
  logic [BURST_ADDR_W-1:0] first_addr_s4_q;
  logic [BURST_ADDR_W-1:0] last_addr_s4_q;

  always_ff @(posedge clk) begin
    if (s4_free && s3_valid_q) begin
      split_s4_q <= split_s3_q;
      first_addr_s4_q <= base_s3_q + offset_s3_q;
      last_addr_s4_q <= base_s3_q + offset_s3_q
          + BURST_ADDR_W'(split_s3_q.row_bursts) - BURST_ADDR_W'(1);
    end
  end

  // SPLITTER STATE
  split_row_t split_q;
  logic [BURST_ADDR_W-1:0] split_addr_q;
  logic [BURST_ADDR_W-1:0] split_first_addr_q;
  logic [BURST_IDX_W-1:0] split_burst_q;
  logic [ROW_BURSTS_W-1:0] split_left_q;  // allocations still to make for the row
  logic split_param_q;  // next burst is the parameter burst of an INT row
  logic [RB_IDX_W-1:0] split_param_idx_q;

  assign emit = split_valid_q && rr_ag_free_valid;
  assign split_last = split_left_q == ROW_BURSTS_W'(1);
  assign split_take = !split_valid_q || (emit && split_last);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      split_valid_q <= 1'b0;
    end else if (split_take) begin
      split_valid_q <= s4_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (split_take && s4_valid_q) begin
      split_q <= split_s4_q;
      split_first_addr_q <= first_addr_s4_q;
      if (split_s4_q.marker) begin
        split_addr_q  <= first_addr_s4_q;
        split_burst_q <= '0;
        split_left_q  <= ROW_BURSTS_W'(1);
        split_param_q <= 1'b0;
      end else if (split_s4_q.int_row) begin
        split_addr_q  <= last_addr_s4_q;
        split_burst_q <= BURST_IDX_W'(split_s4_q.row_bursts - ROW_BURSTS_W'(1));
        split_left_q  <= split_s4_q.row_bursts;
        split_param_q <= 1'b1;
      end else begin
        split_addr_q  <= first_addr_s4_q;
        split_burst_q <= '0;
        split_left_q  <= split_s4_q.row_bursts;
        split_param_q <= 1'b0;
      end
    end else if (emit) begin
      split_left_q  <= split_left_q - ROW_BURSTS_W'(1);
      split_param_q <= 1'b0;
      if (split_param_q) begin
        split_addr_q  <= split_first_addr_q;
        split_burst_q <= '0;
      end else begin
        split_addr_q  <= split_addr_q + BURST_ADDR_W'(1);
        split_burst_q <= split_burst_q + BURST_IDX_W'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (emit && split_param_q) split_param_idx_q <= rr_ag_free_idx;
  end

  // ADDRESS MAP
  /* verilator lint_off UNUSEDSIGNAL */
  logic [BURST_ADDR_W-1:0] split_above_col;  // top bits are zero below 2^(c+22)
  /* verilator lint_on UNUSEDSIGNAL */
  logic [DRAM_COL_W-1:0] split_col_mask;
  logic split_subch;
  rq_req_t split_rq;

  assign split_above_col = split_addr_q >> col_bits_q;
  assign split_col_mask = ~({DRAM_COL_W{1'b1}} << col_bits_q);
  assign split_subch = split_above_col[0];

  always_comb begin
    split_rq.col = split_addr_q[DRAM_COL_W-1:0] & split_col_mask;
    split_rq.bg = split_above_col[1+:BG_W];
    split_rq.bank = split_above_col[1+BG_W+:BANK_W];
    split_rq.row = split_above_col[1+BG_W+BANK_W+:DRAM_ROW_W];
    split_rq.rb_idx = rr_ag_free_idx;
    split_rq.rank_slot = split_q.rank_slot;
  end

  // ALLOCATION
  always_comb begin
    ag_rr_alloc_meta = '0;
    ag_rr_alloc_meta.tenant = split_q.tenant;
    ag_rr_alloc_meta.rank_slot = split_q.rank_slot;
    ag_rr_alloc_meta.copy = split_q.copy;
    ag_rr_alloc_meta.fmt = split_q.fmt;
    ag_rr_alloc_meta.dim = split_q.dim;
    ag_rr_alloc_meta.row_bursts = split_q.row_bursts;
    ag_rr_alloc_meta.burst_idx = split_burst_q;
    ag_rr_alloc_meta.weight = split_q.weight;
    ag_rr_alloc_meta.weighted = split_q.weighted;
    ag_rr_alloc_meta.det = split_q.det;
    ag_rr_alloc_meta.end_mark = split_q.end_mark && split_last;
    ag_rr_alloc_meta.marker = split_q.marker;
    ag_rr_alloc_meta.poison = split_q.poison;
    ag_rr_alloc_meta.cause = split_q.cause;
    ag_rr_alloc_meta.param_burst = split_param_q;
    ag_rr_alloc_meta.param_idx = (split_q.int_row && !split_param_q) ? split_param_idx_q : '0;
    ag_rr_alloc_meta.subch = split_q.marker ? 1'b0 : split_subch;
  end

  assign ag_rr_alloc_valid = emit;
  assign ag_rd_slot_alloc_valid = emit;
  assign ag_rd_slot_alloc_slot = split_q.rank_slot;
  assign ag_res_abort_end_valid = emit && split_q.abort_end;
  assign ag_res_abort_end_slot = split_q.rank_slot;

  // READ QUEUE REQUEST
  // The request leaves one cycle after its allocation, so the return buffer entry is
  // always taken before the burst is queued.
  logic [NUM_SUBCH-1:0] ds_valid_q;
  rq_req_t ds_req_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ds_valid_q <= '0;
    end else begin
      ds_valid_q[0] <= emit && !split_q.marker && !split_subch;
      ds_valid_q[1] <= emit && !split_q.marker && split_subch;
    end
  end

  always_ff @(posedge clk) begin
    if (emit && !split_q.marker) ds_req_q <= split_rq;
  end

  assign ag_ds_req_valid = ds_valid_q;
  assign ag_ds_req = {NUM_SUBCH{ds_req_q}};

  // RESERVATION RETURN AND REFUSAL COUNT
  logic ret_valid_q;
  credit_ret_t ret_q;
  logic bounds_err_valid_q;
  logic [TENANT_W-1:0] bounds_err_tenant_q;
  credit_ret_t ret_d;
  logic [ROW_BURSTS_W-1:0] refused_cost;

  // A row of a table with no bursts or more than 16 is reserved as one burst.
  assign refused_cost = ((split_q.row_bursts == '0) ||
      (split_q.row_bursts > ROW_BURSTS_W'(MaxRowBursts))) ? ROW_BURSTS_W'(1) : split_q.row_bursts;

  always_comb begin
    ret_d = '0;
    if (split_q.refused) begin
      ret_d.rq0 = refused_cost;
      ret_d.rq1 = refused_cost;
      ret_d.rb  = refused_cost - ROW_BURSTS_W'(1);
    end else if (!split_q.marker) begin
      ret_d.rq0 = ROW_BURSTS_W'(split_subch);
      ret_d.rq1 = ROW_BURSTS_W'(!split_subch);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ret_valid_q <= 1'b0;
      bounds_err_valid_q <= 1'b0;
    end else begin
      ret_valid_q <= emit && (ret_d != '0);
      bounds_err_valid_q <= emit && split_q.refused;
    end
  end

  always_ff @(posedge clk) begin
    if (emit) begin
      ret_q <= ret_d;
      bounds_err_tenant_q <= split_q.tenant;
    end
  end

  assign ag_sched_ret_valid = ret_valid_q;
  assign ag_sched_ret = ret_q;
  assign ag_regs_bounds_err_valid = bounds_err_valid_q;
  assign ag_regs_bounds_err_tenant = bounds_err_tenant_q;

endmodule
