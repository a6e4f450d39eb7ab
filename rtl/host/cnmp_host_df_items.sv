// Item builder: per-tenant item state, prefetch buffer reads and the head item queues.
module cnmp_host_df_items
  import cnmp_pkg::*;
  import cnmp_host_df_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input host_tenant_cfg_t [NUM_TENANTS-1:0] regs_tenant_cfg,

    // DESCRIPTORS
    input  logic     [NUM_TENANTS-1:0] rings_items_valid,
    input  df_desc_t [NUM_TENANTS-1:0] rings_items_desc,
    output logic                       items_rings_retire_valid,
    output logic     [   TENANT_W-1:0] items_rings_retire_tenant,

    // STREAMS
    input  logic [NUM_TENANTS-1:0][DF_STREAMS-1:0]               pf_items_ready,
    input  logic [NUM_TENANTS-1:0][DF_STREAMS-1:0]               pf_items_error,
    input  logic [NUM_TENANTS-1:0][DF_STREAMS-1:0][DF_ROW_W-1:0] pf_items_row,
    output logic                                                 items_pf_start_valid,
    output logic [   TENANT_W-1:0]                               items_pf_start_tenant,
    output logic                                                 items_pf_restart_valid,
    output logic [   TENANT_W-1:0]                               items_pf_restart_tenant,
    output logic [   OFFSET_W-1:0]                               items_pf_restart_pos,
    output logic                                                 items_pf_stop_valid,
    output logic [   TENANT_W-1:0]                               items_pf_stop_tenant,
    output logic [ DF_STREAMS-1:0]                               items_pf_consume,
    output logic [   TENANT_W-1:0]                               items_pf_consume_tenant,
    output logic [NUM_TENANTS-1:0][  OFFSET_W-1:0]               items_pf_bag_end,

    // PREFETCH BUFFER READ
    output logic                  items_ram_idx_re,
    output logic [  DF_ROW_W-1:0] items_ram_idx_row,
    input  logic [AXI_DATA_W-1:0] ram_items_idx_rdata,
    output logic                  items_ram_ow_re,
    output logic [  DF_ROW_W-1:0] items_ram_ow_row,
    input  logic [AXI_DATA_W-1:0] ram_items_ow_rdata,

    // ERRORS
    output logic      df_regs_err_valid,
    output host_err_t df_regs_err,

    // SPLITTER
    output logic       [NUM_TENANTS-1:0] df_sp_item_valid,
    output host_item_t [NUM_TENANTS-1:0] df_sp_item,
    input  logic       [NUM_TENANTS-1:0] sp_df_item_pop,

    output logic [NUM_TENANTS-1:0] items_tenant_busy
);

  typedef enum logic [2:0] {
    PH_IDLE  = 3'd0,  // no descriptor started
    PH_PRIME = 3'd1,  // read the first offset
    PH_BAG   = 3'd2,  // read the offset that ends the bag
    PH_IDX   = 3'd3,
    PH_END   = 3'd4
  } phase_e;

  typedef enum logic [3:0] {
    OP_NONE      = 4'd0,
    OP_DESC      = 4'd1,
    OP_PRIME     = 4'd2,
    OP_BAG       = 4'd3,
    OP_IDX       = 4'd4,
    OP_END       = 4'd5,
    OP_ABORT_BAG = 4'd6,
    OP_ABORT_IDX = 4'd7
  } op_kind_e;

  localparam int LenW = 17;
  localparam logic [LenW-1:0] LenSat = '1;

  // TENANT STATE
  phase_e [NUM_TENANTS-1:0] phase_q;
  logic [NUM_TENANTS-1:0][31:0] bag_q;  // current bag number
  logic [NUM_TENANTS-1:0][LenW-1:0] remaining_q;  // indices left in the bag
  logic [NUM_TENANTS-1:0][OFFSET_W-1:0] pos_q;  // next index position
  logic [NUM_TENANTS-1:0][OFFSET_W-1:0] prev_off_q;  // offset that starts the next bag
  logic [NUM_TENANTS-1:0][OFFSET_W-1:0] bag_end_q;
  logic [NUM_TENANTS-1:0][DF_WORD_W-1:0] off_word_q;
  logic [NUM_TENANTS-1:0][DF_WORD_W-1:0] idx_word_q;
  logic [NUM_TENANTS-1:0][DF_WORD_W-1:0] wgt_word_q;
  logic [NUM_TENANTS-1:0] end_error_q;  // ITEM_END carries the AXI read error
  logic [NUM_TENANTS-1:0] busy_q;  // an offset read is in the second stage

  // HEAD ITEM QUEUES
  df_item_t [NUM_TENANTS-1:0][DF_QUEUE_DEPTH-1:0] entry_q;
  logic [NUM_TENANTS-1:0][DF_QCNT_W-1:0] count_q;

  // SECOND STAGE
  logic g1_valid_q;
  logic [TENANT_W-1:0] g1_tenant_q;
  op_kind_e g1_op_q;
  logic g1_produce_q;
  df_item_t g1_item_q;
  logic [DF_WORD_W-1:0] g1_idx_word_q;
  logic [DF_WORD_W-1:0] g1_wgt_word_q;
  logic [DF_WORD_W-1:0] g1_off_word_q;
  logic g1_weighted_q;
  logic g1_last_bag_q;
  logic [OFFSET_W-1:0] g1_prev_off_q;
  logic [OFFSET_W-1:0] g1_pos_q;
  logic [31:0] g1_bag_q;

  // verilator lint_off UNUSEDSIGNAL
  function automatic desc_info_t desc_info(input df_desc_t desc);
    // verilator lint_on UNUSEDSIGNAL
    desc_info = '0;
    desc_info.out_ptr = desc.out_ptr;
    desc_info.bags = desc.bags;
    desc_info.desc_index = desc.desc_index;
    desc_info.tag = desc.tag;
    desc_info.dim = desc.dim;
    desc_info.table_id = desc.table_id;
    desc_info.det = desc.det;
    desc_info.fmt = desc.fmt;
    desc_info.op = desc.op;
  endfunction

  // OPERATION PER TENANT
  op_kind_e [NUM_TENANTS-1:0] op;
  logic [NUM_TENANTS-1:0] produce;
  logic [NUM_TENANTS-1:0] cand;
  logic [NUM_TENANTS-1:0][2:0] idx_count;
  logic [NUM_TENANTS-1:0] idx_last;

  always_comb begin
    for (int t = 0; t < NUM_TENANTS; t++) begin
      logic weighted;
      logic teardown;
      logic [DF_WORD_W:0] idx_left;
      logic [DF_WORD_W:0] wgt_left;
      logic [LenW-1:0] count;
      logic inflight;
      logic room;
      weighted = rings_items_desc[t].op == OP_WSUM;
      teardown = regs_tenant_cfg[t].teardown;
      op[t] = OP_NONE;
      case (phase_q[t])
        PH_IDLE: begin
          if (rings_items_valid[t]) begin
            op[t] = OP_DESC;
          end
        end
        PH_PRIME, PH_BAG: begin
          if (teardown) begin
            op[t] = OP_END;
          end else if (pf_items_error[t][STREAM_OFF]) begin
            op[t] = OP_ABORT_BAG;
          end else if (pf_items_ready[t][STREAM_OFF]) begin
            op[t] = (phase_q[t] == PH_PRIME) ? OP_PRIME : OP_BAG;
          end
        end
        PH_IDX: begin
          if (teardown || pf_items_error[t][STREAM_IDX] ||
              (weighted && pf_items_error[t][STREAM_WGT])) begin
            op[t] = OP_ABORT_IDX;
          end else if (pf_items_ready[t][STREAM_IDX] &&
                       (!weighted || pf_items_ready[t][STREAM_WGT])) begin
            op[t] = OP_IDX;
          end
        end
        PH_END:  op[t] = OP_END;
        default: op[t] = OP_NONE;
      endcase

      // Pairs up to the end of the bag and of the current index and weight lines
      idx_left = (DF_WORD_W + 1)'(DF_WORDS) - {1'b0, idx_word_q[t]};
      wgt_left = weighted ? (DF_WORD_W + 1)'(DF_WORDS) - {1'b0, wgt_word_q[t]} :
          (DF_WORD_W + 1)'(DF_WORDS);
      count = LenW'(DF_ITEM_PAIRS);
      if (remaining_q[t] < count) count = remaining_q[t];
      if (LenW'(idx_left) < count) count = LenW'(idx_left);
      if (LenW'(wgt_left) < count) count = LenW'(wgt_left);
      idx_count[t] = 3'(count);
      idx_last[t] = remaining_q[t] == count;

      produce[t] = op[t] != OP_NONE && op[t] != OP_PRIME;
      inflight = g1_valid_q && g1_produce_q && g1_tenant_q == TENANT_W'(t);
      room = (32'(count_q[t]) + 32'(inflight)) < DF_QUEUE_DEPTH;
      cand[t] = op[t] != OP_NONE && !busy_q[t] && (!produce[t] || room);
    end
  end

  // SELECTION
  // verilator lint_off UNUSEDSIGNAL
  logic [NUM_TENANTS-1:0] grant;
  // verilator lint_on UNUSEDSIGNAL
  logic [TENANT_W-1:0] sel;
  logic sel_valid;

  cnmp_arb_rr #(
      .N(NUM_TENANTS)
  ) u_arb (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_req       (cand),
      .in_advance   (1'b1),
      .out_grant    (grant),
      .out_grant_idx(sel),
      .out_valid    (sel_valid)
  );

  op_kind_e sel_op;
  df_desc_t sel_desc;
  logic sel_weighted;
  logic sel_axi_abort;
  df_item_t sel_item;

  assign sel_op = sel_valid ? op[sel] : OP_NONE;
  assign sel_desc = rings_items_desc[sel];
  assign sel_weighted = sel_desc.op == OP_WSUM;
  assign sel_axi_abort = !regs_tenant_cfg[sel].teardown;

  always_comb begin
    bag_info_t info;
    info = '0;
    info.number = bag_q[sel];
    sel_item = '0;
    case (sel_op)
      OP_DESC: begin
        sel_item.kind = ITEM_DESC;
        sel_item.error = sel_desc.refused;
        sel_item.cause = sel_desc.refused ? CAUSE_DESC : CAUSE_NONE;
        sel_item.payload = 256'(desc_info(sel_desc));
      end
      OP_BAG: begin
        sel_item.kind = ITEM_BAG;
      end
      OP_ABORT_BAG: begin
        sel_item.kind = ITEM_BAG;
        sel_item.error = 1'b1;
        sel_item.cause = CAUSE_AXI_RD;
        sel_item.payload = 256'(info);
      end
      OP_IDX: begin
        sel_item.kind  = ITEM_IDX;
        sel_item.count = idx_count[sel];
        sel_item.last  = idx_last[sel];
      end
      OP_ABORT_IDX: begin
        sel_item.kind  = ITEM_IDX;
        sel_item.error = 1'b1;
        sel_item.cause = sel_axi_abort ? CAUSE_AXI_RD : CAUSE_TEARDOWN;
        sel_item.last  = 1'b1;
      end
      OP_END: begin
        sel_item.kind = ITEM_END;
        sel_item.error = end_error_q[sel];
        sel_item.cause = end_error_q[sel] ? CAUSE_AXI_RD : CAUSE_NONE;
        sel_item.payload = 256'(desc_info(sel_desc));
      end
      default: sel_item = '0;
    endcase
  end

  // PREFETCH BUFFER READ
  assign items_ram_idx_re = sel_op == OP_IDX;
  assign items_ram_idx_row = pf_items_row[sel][STREAM_IDX];
  assign items_ram_ow_re = sel_op == OP_PRIME || sel_op == OP_BAG ||
      (sel_op == OP_IDX && sel_weighted);
  assign items_ram_ow_row = (sel_op == OP_IDX) ? pf_items_row[sel][STREAM_WGT] :
      pf_items_row[sel][STREAM_OFF];

  // STREAM CONTROL
  logic sel_last_bag;
  logic sel_idx_line_done;
  logic sel_wgt_line_done;

  assign sel_last_bag = bag_q[sel] + 1'b1 == sel_desc.bags;
  assign sel_idx_line_done = 32'(idx_word_q[sel]) + 32'(idx_count[sel]) == DF_WORDS;
  assign sel_wgt_line_done = 32'(wgt_word_q[sel]) + 32'(idx_count[sel]) == DF_WORDS;

  always_comb begin
    items_pf_consume = '0;
    case (sel_op)
      OP_PRIME: items_pf_consume[STREAM_OFF] = off_word_q[sel] == '1;
      OP_BAG:   items_pf_consume[STREAM_OFF] = off_word_q[sel] == '1 || sel_last_bag;
      OP_IDX: begin
        items_pf_consume[STREAM_IDX] = sel_idx_line_done;
        items_pf_consume[STREAM_WGT] = sel_weighted && sel_wgt_line_done;
      end
      default:  items_pf_consume = '0;
    endcase
  end

  assign items_pf_consume_tenant = sel;
  assign items_pf_start_valid = sel_op == OP_DESC && !sel_desc.refused && !sel_desc.axi_error &&
      sel_desc.bags != '0 && !regs_tenant_cfg[sel].teardown;
  assign items_pf_start_tenant = sel;
  assign items_pf_stop_valid = sel_op == OP_END;
  assign items_pf_stop_tenant = sel;
  assign items_rings_retire_valid = sel_op == OP_END || (sel_op == OP_DESC && sel_desc.refused);
  assign items_rings_retire_tenant = sel;
  assign items_pf_bag_end = bag_end_q;

  // ERROR LOG
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      df_regs_err_valid <= 1'b0;
      df_regs_err <= '0;
    end else begin
      df_regs_err_valid <= 1'b0;
      df_regs_err.tenant <= sel;
      df_regs_err.merge_slot <= '0;
      df_regs_err.bag <= bag_q[sel][15:0];
      df_regs_err.bag_valid <= 1'b0;
      df_regs_err.desc_valid <= 1'b1;
      df_regs_err.desc_slot <= 1'b0;
      df_regs_err.desc_index <= sel_desc.desc_index;
      df_regs_err.dest_valid <= 1'b0;
      df_regs_err.dest <= '0;
      if (sel_op == OP_DESC && sel_desc.refused) begin
        df_regs_err_valid <= 1'b1;
        df_regs_err.cause <= CAUSE_DESC;
      end else if ((sel_op == OP_DESC && sel_desc.axi_error) || sel_op == OP_ABORT_BAG ||
                   (sel_op == OP_ABORT_IDX && sel_axi_abort)) begin
        df_regs_err_valid <= 1'b1;
        df_regs_err.cause <= CAUSE_AXI_RD;
      end
    end
  end

  // SECOND STAGE REGISTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      g1_valid_q <= 1'b0;
      g1_tenant_q <= '0;
      g1_op_q <= OP_NONE;
      g1_produce_q <= 1'b0;
      g1_item_q <= '0;
      g1_idx_word_q <= '0;
      g1_wgt_word_q <= '0;
      g1_off_word_q <= '0;
      g1_weighted_q <= 1'b0;
      g1_last_bag_q <= 1'b0;
      g1_prev_off_q <= '0;
      g1_pos_q <= '0;
      g1_bag_q <= '0;
    end else begin
      g1_valid_q <= sel_op != OP_NONE;
      if (sel_op != OP_NONE) begin
        g1_tenant_q <= sel;
        g1_op_q <= sel_op;
        g1_produce_q <= produce[sel];
        g1_item_q <= sel_item;
        g1_idx_word_q <= idx_word_q[sel];
        g1_wgt_word_q <= wgt_word_q[sel];
        g1_off_word_q <= off_word_q[sel];
        g1_weighted_q <= sel_weighted;
        g1_last_bag_q <= sel_last_bag;
        g1_prev_off_q <= prev_off_q[sel];
        g1_pos_q <= pos_q[sel];
        g1_bag_q <= bag_q[sel];
      end
    end
  end

  // SECOND STAGE: ITEM CONTENT AND OFFSETS
  df_item_t g1_item;
  logic [OFFSET_W-1:0] g1_offset;
  logic [OFFSET_W:0] g1_diff;
  logic g1_decreasing;
  logic g1_long;
  logic g1_good_bag;
  logic [LenW-1:0] g1_length;

  assign g1_offset = ram_items_ow_rdata[32*g1_off_word_q+:32];
  assign g1_diff = {1'b0, g1_offset} - {1'b0, g1_prev_off_q};
  assign g1_decreasing = g1_offset < g1_prev_off_q;
  assign g1_long = !g1_decreasing && g1_diff > (OFFSET_W + 1)'(BAG_LEN_MAX);
  assign g1_good_bag = !g1_decreasing && !g1_long;
  assign g1_length = g1_decreasing ? '0 : (g1_diff > (OFFSET_W + 1)'(LenSat)) ? LenSat :
      g1_diff[LenW-1:0];

  logic [DF_ITEM_PAIRS-1:0][INDEX_W-1:0] g1_index;
  logic [DF_ITEM_PAIRS-1:0][FP32_W-1:0] g1_weight;
  bag_info_t g1_info;

  always_comb begin
    for (int k = 0; k < DF_ITEM_PAIRS; k++) begin
      logic [DF_WORD_W-1:0] iw;
      logic [DF_WORD_W-1:0] ww;
      iw = g1_idx_word_q + DF_WORD_W'(k);
      ww = g1_wgt_word_q + DF_WORD_W'(k);
      g1_index[k] = (k < int'(g1_item_q.count)) ? ram_items_idx_rdata[32*iw+:32] : '0;
      g1_weight[k] = (k < int'(g1_item_q.count) && g1_weighted_q) ?
          ram_items_ow_rdata[32*ww+:32] : '0;
    end
    g1_info = '0;
    g1_info.number = g1_bag_q;
    g1_info.length = g1_length;
  end

  always_comb begin
    g1_item = g1_item_q;
    if (g1_op_q == OP_IDX) begin
      g1_item.payload = {g1_weight, g1_index};
    end else if (g1_op_q == OP_BAG) begin
      g1_item.payload = 256'(g1_info);
      g1_item.error   = !g1_good_bag;
      g1_item.cause   = g1_decreasing ? CAUSE_OFFSETS : g1_long ? CAUSE_BAG_LEN : CAUSE_NONE;
    end
  end

  // Restarts move the index and weight streams to a bag that does not follow the last one.
  logic g1_prime;
  logic g1_bag_restart;

  assign g1_prime = g1_valid_q && g1_op_q == OP_PRIME;
  assign g1_bag_restart = g1_valid_q && g1_op_q == OP_BAG && g1_good_bag && g1_diff != '0 &&
      g1_pos_q != g1_prev_off_q;

  assign items_pf_restart_valid = g1_prime || g1_bag_restart;
  assign items_pf_restart_tenant = g1_tenant_q;
  assign items_pf_restart_pos = g1_prime ? g1_offset : g1_prev_off_q;

  // TENANT STATE UPDATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= '{default: PH_IDLE};
      bag_q <= '0;
      remaining_q <= '0;
      pos_q <= '0;
      prev_off_q <= '0;
      bag_end_q <= '0;
      off_word_q <= '0;
      idx_word_q <= '0;
      wgt_word_q <= '0;
      end_error_q <= '0;
      busy_q <= '0;
    end else begin
      for (int t = 0; t < NUM_TENANTS; t++) begin
        // verilator lint_off UNUSEDSIGNAL
        df_desc_t desc;
        // verilator lint_on UNUSEDSIGNAL
        desc = rings_items_desc[t];

        // First stage. A descriptor that arrives under teardown is still announced and ended
        // at once, so that it gets its completion entry.
        if (sel_valid && int'(sel) == t) begin
          case (op[t])
            OP_DESC: begin
              bag_q[t] <= '0;
              end_error_q[t] <= desc.axi_error;
              bag_end_q[t] <= '0;
              off_word_q[t] <= desc.off_ptr[5:2];
              if (desc.refused) begin
                phase_q[t] <= PH_IDLE;
              end else if (desc.axi_error || desc.bags == '0 || regs_tenant_cfg[t].teardown) begin
                phase_q[t] <= PH_END;
              end else begin
                phase_q[t] <= PH_PRIME;
              end
            end
            OP_PRIME, OP_BAG: begin
              busy_q[t] <= 1'b1;
              off_word_q[t] <= off_word_q[t] + 1'b1;
            end
            OP_IDX: begin
              remaining_q[t] <= remaining_q[t] - LenW'(idx_count[t]);
              pos_q[t] <= pos_q[t] + OFFSET_W'(idx_count[t]);
              idx_word_q[t] <= idx_word_q[t] + DF_WORD_W'(idx_count[t]);
              wgt_word_q[t] <= wgt_word_q[t] + DF_WORD_W'(idx_count[t]);
              if (idx_last[t]) begin
                bag_q[t]   <= bag_q[t] + 1'b1;
                phase_q[t] <= (bag_q[t] + 1'b1 == desc.bags) ? PH_END : PH_BAG;
              end
            end
            OP_END: phase_q[t] <= PH_IDLE;
            OP_ABORT_BAG: begin
              phase_q[t] <= PH_END;
              end_error_q[t] <= 1'b1;
            end
            OP_ABORT_IDX: begin
              phase_q[t] <= PH_END;
              end_error_q[t] <= !regs_tenant_cfg[t].teardown;
            end
            default: begin
            end
          endcase
        end

        // Second stage, for the offset reads of a tenant marked busy
        if (g1_valid_q && int'(g1_tenant_q) == t &&
            (g1_op_q == OP_PRIME || g1_op_q == OP_BAG)) begin
          busy_q[t] <= 1'b0;
          prev_off_q[t] <= g1_offset;
          if (g1_op_q == OP_PRIME) begin
            pos_q[t] <= g1_offset;
            bag_end_q[t] <= g1_offset;
            idx_word_q[t] <= desc.idx_ptr[5:2] + g1_offset[DF_WORD_W-1:0];
            wgt_word_q[t] <= desc.wgt_ptr[5:2] + g1_offset[DF_WORD_W-1:0];
            phase_q[t] <= PH_BAG;
          end else if (g1_good_bag && g1_diff != '0) begin
            remaining_q[t] <= g1_diff[LenW-1:0];
            bag_end_q[t] <= g1_offset;
            phase_q[t] <= PH_IDX;
            if (g1_bag_restart) begin
              pos_q[t] <= g1_prev_off_q;
              idx_word_q[t] <= desc.idx_ptr[5:2] + g1_prev_off_q[DF_WORD_W-1:0];
              wgt_word_q[t] <= desc.wgt_ptr[5:2] + g1_prev_off_q[DF_WORD_W-1:0];
            end
          end else begin
            bag_q[t]   <= bag_q[t] + 1'b1;
            phase_q[t] <= g1_last_bag_q ? PH_END : PH_BAG;
          end
        end
      end
    end
  end

  // HEAD ITEM QUEUES
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int t = 0; t < NUM_TENANTS; t++) begin
        entry_q[t] <= '0;
      end
      count_q <= '0;
    end else begin
      for (int t = 0; t < NUM_TENANTS; t++) begin
        logic push;
        logic pop;
        logic [DF_QCNT_W-1:0] slot;
        push = g1_valid_q && g1_produce_q && int'(g1_tenant_q) == t;
        pop  = sp_df_item_pop[t] && count_q[t] != '0;
        slot = count_q[t] - DF_QCNT_W'(pop);
        if (pop) begin
          for (int e = 0; e < DF_QUEUE_DEPTH - 1; e++) begin
            entry_q[t][e] <= entry_q[t][e+1];
          end
        end
        if (push) begin
          entry_q[t][slot] <= g1_item;
        end
        if (push || pop) begin
          count_q[t] <= count_q[t] + DF_QCNT_W'(push) - DF_QCNT_W'(pop);
        end
      end
    end
  end

  always_comb begin
    for (int t = 0; t < NUM_TENANTS; t++) begin
      df_item_t head;
      logic is_idx;
      head = entry_q[t][0];
      is_idx = head.kind == ITEM_IDX;
      df_sp_item_valid[t] = count_q[t] != '0;
      df_sp_item[t].kind = head.kind;
      df_sp_item[t].error = head.error;
      df_sp_item[t].cause = head.cause;
      df_sp_item[t].count = head.count;
      df_sp_item[t].last = head.last;
      df_sp_item[t].index = is_idx ? head.payload[127:0] : '0;
      df_sp_item[t].weight = is_idx ? head.payload[255:128] : '0;
      df_sp_item[t].info = is_idx ? '0 : head.payload[191:0];
      items_tenant_busy[t] = phase_q[t] != PH_IDLE || count_q[t] != '0 || busy_q[t] ||
          (g1_valid_q && g1_tenant_q == TENANT_W'(t));
    end
  end

endmodule
