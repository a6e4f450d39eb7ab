// Status and chunk responses of the packet port, on a fixed-latency pipeline.
module cnmp_rank_result
  import cnmp_pkg::*;
#(
    localparam int RdSeqWidth = 8,
    localparam int WordWidth = $clog2(ACC_WORDS_PER_COPY),
    localparam int TermPosWidth = COPY_W + WordWidth + 1  // slot ring position in halves
) (
    input logic clk,
    input logic rst_n,

    // PACKET READS
    input  logic                        ctl_rank_pkt_rd_valid,
    input  pkt_rd_req_t                 ctl_rank_pkt_rd_req,
    output logic                        rank_ctl_pkt_rsp_valid,
    output rsp_hdr_t                    rank_ctl_pkt_rsp_hdr,
    output logic        [PAYLOAD_W-1:0] rank_ctl_pkt_rsp_payload,

    // CONFIGURATION
    // verilator lint_off UNUSEDSIGNAL
    // Only the rank id of the configuration is used here.
    input rank_cfg_t                    regs_cfg,
    // verilator lint_on UNUSEDSIGNAL
    input rank_table_t [NUM_TABLES-1:0] regs_tables,
    input logic        [RdSeqWidth-1:0] regs_res_rd_seq,
    input logic        [REG_ADDR_W-1:0] regs_res_rd_addr,
    input logic        [REG_DATA_W-1:0] regs_res_rd_data,

    // MAILBOX STATUS
    input logic [NUM_TENANTS-1:0][CREDIT_W-1:0] mbx_res_credits,
    input logic [NUM_TENANTS-1:0]               mbx_res_fifo_empty,
    input logic [    EPOCH_W-1:0]               mbx_res_epoch,

    // ROW STREAM, for the table of each slot's bag
    input logic     mbx_ag_row_valid,
    // verilator lint_off UNUSEDSIGNAL
    // Only the slot and table of a row are used here.
    input row_req_t mbx_ag_row,
    // verilator lint_on UNUSEDSIGNAL
    input logic     ag_mbx_row_ready,

    // ABORT MARKER ALLOCATIONS
    input logic               ag_res_abort_end_valid,
    input logic [RSLOT_W-1:0] ag_res_abort_end_slot,

    // SLOTS
    input  slot_state_t [ RANK_SLOTS-1:0] slots_state,
    input  logic        [ RANK_SLOTS-1:0] slots_res_free,
    input  logic        [NUM_TENANTS-1:0] slots_res_tenant_idle,
    output logic                          res_slots_free_valid,
    output logic        [    RSLOT_W-1:0] res_slots_free_slot,

    // REDUCTION
    input  logic [RANK_SLOTS-1:0]                   rd_res_complete,
    input  logic [RANK_SLOTS-1:0]                   rd_res_error,
    input  logic [RANK_SLOTS-1:0][     CAUSE_W-1:0] rd_res_cause,
    input  logic [RANK_SLOTS-1:0][  ACC_COPIES-1:0] rd_res_touched,
    input  logic [RANK_SLOTS-1:0][TERM_COUNT_W-1:0] rd_res_term_avail,
    input  logic [RANK_SLOTS-1:0][TermPosWidth-1:0] rd_res_term_head,
    output logic                                    res_rd_acc_rd_valid,
    output logic [   RSLOT_W-1:0]                   res_rd_acc_rd_slot,
    output logic [ WordWidth-1:0]                   res_rd_acc_rd_word,
    input  logic                                    rd_res_acc_rd_valid,
    input  logic [ACC_COPIES-1:0][  ACC_WORD_W-1:0] rd_res_acc_rd_data,
    output logic                                    res_rd_term_pop_valid,
    output logic [   RSLOT_W-1:0]                   res_rd_term_pop_slot
);

  // PIPELINE
  // Every read takes the same path, so responses leave in request order. The decision stage is
  // s1, the accumulator read is seen by the reduction in s2 and its data returns in s5, the fold
  // takes s6 to s11, and the response register is loaded in s12.
  localparam int AccReadLatency = 3;
  localparam int FoldStage = 2 + AccReadLatency;
  localparam int LastStage = 12;
  localparam int ChunksWidth = CHUNK_W + 1;
  localparam int StatusDepth = PKT_RD_OUTSTANDING;

  typedef struct packed {
    logic                  hit;
    logic                  half;
    logic [ACC_COPIES-1:0] copies;
    logic                  zero;
    logic [COPY_W-1:0]     rotate;
  } fold_ctl_t;

  typedef struct packed {
    logic     valid;
    logic     fold;
    rsp_hdr_t hdr;
  } rsp_stage_t;

  // Ring position of a deterministic term, split into accumulator coordinates.
  typedef struct packed {
    logic [COPY_W-1:0]    copy;
    logic [WordWidth-1:0] word;
    logic                 half;
  } term_pos_t;

  status_t status_s0;
  logic status_push_s0;
  status_t status_out;
  // verilator lint_off UNUSEDSIGNAL
  // The snapshot queue never fills because at most eight reads are outstanding, which the bound
  // checker asserts from these.
  logic status_ready;
  logic status_valid;
  logic [$clog2(StatusDepth+1)-1:0] status_count;
  // verilator lint_on UNUSEDSIGNAL

  logic [RANK_SLOTS-1:0] readable;
  logic [RANK_SLOTS-1:0] status_complete;
  logic [RANK_SLOTS-1:0][TERM_COUNT_W-1:0] status_term_avail;
  logic [RANK_SLOTS-1:0][TABLE_W-1:0] slot_table_q;
  logic [RANK_SLOTS-1:0] done_q;
  logic [RANK_SLOTS-1:0][TERM_SEQ_W-1:0] term_seq_q;
  logic [RANK_SLOTS-1:0] pop_now;  // pop decided this cycle
  logic [RANK_SLOTS-1:0] pop_pending;  // pop seen by the reduction this cycle

  logic req_valid_s1_q;
  pkt_rd_req_t req_s1_q;
  logic [RSLOT_W-1:0] slot_s1;
  logic det_s1;
  logic [ChunksWidth-1:0] chunks_s1;
  logic chunk_read_s1;
  logic unsized_s1;
  logic in_range_s1;
  logic last_chunk_s1;
  logic sum_ok_s1;
  logic term_ok_s1;
  logic chunk_ok_s1;
  logic last_s1;
  logic pop_s1;
  logic pop_free_s1;
  logic hit_s1;
  logic miss_s1;
  logic pending_pop_s1;
  logic [TERM_COUNT_W-1:0] term_avail_s1;
  logic [TermPosWidth-1:0] term_head_s1;
  term_pos_t term_pos_s1;
  logic [WordWidth-1:0] word_s1;
  rsp_hdr_t hdr_s1;
  fold_ctl_t fold_ctl_s1;

  logic tag_valid_q;
  logic [RSLOT_W-1:0] tag_slot_q;
  logic [WordWidth-1:0] tag_word_q;

  logic acc_rd_valid_q;
  logic [RSLOT_W-1:0] acc_rd_slot_q;
  logic [WordWidth-1:0] acc_rd_word_q;
  logic free_valid_q;
  logic [RSLOT_W-1:0] free_slot_q;
  logic pop_valid_q;
  logic [RSLOT_W-1:0] pop_slot_q;
  logic [ChunksWidth-1:0] pop_len_q;

  rsp_stage_t [LastStage:2] rsp_q;
  fold_ctl_t [FoldStage:2] fold_ctl_q;
  logic fold_out_valid;
  logic [CHUNK_FP32-1:0][FP32_W-1:0] fold_sum;

  logic rsp_valid_q;
  rsp_hdr_t rsp_hdr_q;
  logic [PAYLOAD_W-1:0] rsp_payload_q;

  // PER-SLOT STATE
  // A default-mode slot is readable from completion until its last chunk is read. The done bit
  // covers the cycles until the slot table has seen that read and lowered active.
  for (genvar s = 0; s < RANK_SLOTS; s++) begin : g_slot

    assign readable[s] = slots_state[s].active && !slots_state[s].aborted &&
        !slots_state[s].det && rd_res_complete[s] && !done_q[s];

    // The reduction sees a pop one cycle after the decision and shows it one cycle later, so
    // the snapshot discounts the pops of the last two decisions.
    assign pop_now[s] = pop_s1 && slot_s1 == RSLOT_W'(s);
    assign pop_pending[s] = pop_valid_q && pop_slot_q == RSLOT_W'(s);
    // Terms of a slot that is free or aborted cannot be read, so the status shows none.
    assign status_term_avail[s] = (!slots_state[s].active || slots_state[s].aborted) ? '0 :
        rd_res_term_avail[s] - TERM_COUNT_W'(pop_now[s]) - TERM_COUNT_W'(pop_pending[s]);

    assign status_complete[s] = slots_state[s].det ?
        (slots_state[s].active && status_term_avail[s] != '0) :
        (readable[s] && !(last_s1 && slot_s1 == RSLOT_W'(s)));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        done_q[s] <= 1'b0;
      end else begin
        done_q[s] <= slots_state[s].active && (done_q[s] || (last_s1 && slot_s1 == RSLOT_W'(s)));
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        term_seq_q[s] <= '0;
      end else if (!slots_state[s].active) begin
        term_seq_q[s] <= '0;
      end else if (pop_now[s]) begin
        term_seq_q[s] <= term_seq_q[s] + 1'b1;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        slot_table_q[s] <= '0;
      end else if (mbx_ag_row_valid && ag_mbx_row_ready && mbx_ag_row.rank_slot == RSLOT_W'(s)) begin
        slot_table_q[s] <= mbx_ag_row.table_id;
      end
    end
  end

  // STATUS SNAPSHOT
  // The snapshot is taken in the request cycle, so a packet written in that cycle is not seen.
  always_comb begin
    status_s0 = '0;
    status_s0.epoch = mbx_res_epoch;
    status_s0.reg_rd_seq = regs_res_rd_seq;
    status_s0.reg_rd_addr = regs_res_rd_addr;
    status_s0.reg_rd_data = regs_res_rd_data;
    status_s0.slot_complete = status_complete;
    status_s0.slot_free = slots_res_free;
    status_s0.tenant_idle = slots_res_tenant_idle;
    status_s0.fifo_empty = mbx_res_fifo_empty;
    status_s0.credits = mbx_res_credits;
    status_s0.term_avail = status_term_avail;
  end

  assign status_push_s0 = ctl_rank_pkt_rd_valid && ctl_rank_pkt_rd_req.kind == RD_STATUS;

  cnmp_fifo_flop #(
      .WIDTH($bits(status_t)),
      .DEPTH(StatusDepth)
  ) u_status_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (status_push_s0),
      .in_ready (status_ready),
      .in_data  (status_s0),
      .out_valid(status_valid),
      .out_ready(rsp_q[LastStage].valid && rsp_q[LastStage].hdr.rsp_type == RSP_STATUS),
      .out_data (status_out),
      .out_count(status_count)
  );

  // REQUEST REGISTER
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_s1_q <= 1'b0;
    end else begin
      req_valid_s1_q <= ctl_rank_pkt_rd_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (ctl_rank_pkt_rd_valid) begin
      req_s1_q <= ctl_rank_pkt_rd_req;
    end
  end

  // DECISION
  assign slot_s1 = req_s1_q.rank_slot;
  assign det_s1 = slots_state[slot_s1].det;
  assign chunks_s1 = regs_tables[slot_table_q[slot_s1]].dim[DIM_W-1:CHUNK_W];
  assign chunk_read_s1 = req_valid_s1_q && req_s1_q.kind == RD_CHUNK;

  // A table that is not valid, as every table is after a rank reset, gives the bag no length.
  // Every chunk read of its slot returns the partial or head term flagged, and none frees the
  // slot or pops a term, so the slot waits for abort slot from the host.
  assign unsized_s1 = !regs_tables[slot_table_q[slot_s1]].valid || chunks_s1 == '0;
  assign in_range_s1 = unsized_s1 || ChunksWidth'(req_s1_q.chunk) < chunks_s1;
  assign last_chunk_s1 = !unsized_s1 && ChunksWidth'(req_s1_q.chunk) == chunks_s1 - 1'b1;

  // A pop decided in the previous cycle is not yet in the head and count of the reduction.
  assign pending_pop_s1 = pop_valid_q && pop_slot_q == slot_s1;
  assign term_avail_s1 = rd_res_term_avail[slot_s1] - TERM_COUNT_W'(pending_pop_s1);
  assign term_head_s1 = rd_res_term_head[slot_s1] +
      (pending_pop_s1 ? TermPosWidth'(pop_len_q) : '0);
  assign term_pos_s1 = term_head_s1 + TermPosWidth'(req_s1_q.chunk);

  assign sum_ok_s1 = chunk_read_s1 && in_range_s1 && readable[slot_s1];
  assign term_ok_s1 = chunk_read_s1 && in_range_s1 && slots_state[slot_s1].active &&
      !slots_state[slot_s1].aborted && det_s1 && term_avail_s1 != '0;
  assign chunk_ok_s1 = sum_ok_s1 || term_ok_s1;
  assign last_s1 = sum_ok_s1 && last_chunk_s1;
  assign pop_s1 = term_ok_s1 && last_chunk_s1;
  assign pop_free_s1 = pop_s1 && rd_res_complete[slot_s1] && term_avail_s1 == TERM_COUNT_W'(1);

  assign word_s1 = det_s1 ? term_pos_s1.word : req_s1_q.chunk[CHUNK_W-1:1];
  assign hit_s1 = sum_ok_s1 && tag_valid_q && tag_slot_q == slot_s1 && tag_word_q == word_s1;
  assign miss_s1 = chunk_ok_s1 && !hit_s1;

  always_comb begin
    hdr_s1 = '0;
    hdr_s1.rank_id = regs_cfg.rank_id;
    if (req_s1_q.kind == RD_STATUS) begin
      hdr_s1.rsp_type = RSP_STATUS;
    end else if (chunk_ok_s1) begin
      hdr_s1.rsp_type = RSP_CHUNK;
      hdr_s1.det = det_s1;
      hdr_s1.term = det_s1;
      hdr_s1.term_seq = det_s1 ? term_seq_q[slot_s1] : '0;
      hdr_s1.tenant = slots_state[slot_s1].tenant;
      hdr_s1.merge_slot = slots_state[slot_s1].merge_slot;
      hdr_s1.gen = slots_state[slot_s1].gen;
      hdr_s1.rank_slot = slot_s1;
      hdr_s1.chunk = req_s1_q.chunk;
      hdr_s1.error = rd_res_error[slot_s1] || unsized_s1;
      hdr_s1.cause = (rd_res_error[slot_s1] || !unsized_s1) ? rd_res_cause[slot_s1] :
          CAUSE_W'(CAUSE_OWNER);
    end else begin
      hdr_s1.rsp_type  = RSP_EMPTY;
      hdr_s1.rank_slot = slot_s1;
    end
  end

  // A term sits in one copy, so the fold passes it through with the other copies at -0.0.
  always_comb begin
    fold_ctl_s1.hit = hit_s1;
    fold_ctl_s1.rotate = acc_bank('0, word_s1[COPY_W-1:0], slot_s1[COPY_W-1:0]);
    if (det_s1) begin
      fold_ctl_s1.half   = term_pos_s1.half;
      fold_ctl_s1.copies = ACC_COPIES'(1) << term_pos_s1.copy;
      fold_ctl_s1.zero   = 1'b0;
    end else begin
      fold_ctl_s1.half   = req_s1_q.chunk[0];
      fold_ctl_s1.copies = rd_res_touched[slot_s1];
      fold_ctl_s1.zero   = rd_res_touched[slot_s1] == '0;
    end
  end

  // STAGING TAG
  // The tag names the word held in staging. It is dropped once its slot stops being readable,
  // because the slot can then be given to a new bag. Terms never set it, because the reduction
  // may still be writing the other half of their word.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_valid_q <= 1'b0;
      tag_slot_q  <= '0;
      tag_word_q  <= '0;
    end else if (miss_s1) begin
      tag_valid_q <= sum_ok_s1 && !last_s1;
      tag_slot_q  <= slot_s1;
      tag_word_q  <= word_s1;
    end else begin
      tag_valid_q <= tag_valid_q && readable[tag_slot_q] && !(last_s1 && tag_slot_q == slot_s1);
    end
  end

  // SLOTS FREED WITHOUT A READ
  // An aborted slot is freed once its abort end marker has been reduced. A deterministic slot
  // is freed once it is complete with no term left, which is the case when its last packet
  // brings no row after every term has been popped. A slot that completed before its abort
  // still reads as complete until the marker's allocation reaches the reduction's count, so
  // the abort free waits AbortSettle cycles after that allocation before it trusts
  // rd_res_complete.
  localparam int AbortSettle = 3;
  localparam int SettleWidth = $clog2(AbortSettle + 1);

  logic [RANK_SLOTS-1:0] idle_ready;
  logic [RSLOT_W-1:0] idle_pick_idx;
  logic idle_pick_valid;
  logic idle_free;

  for (genvar s = 0; s < RANK_SLOTS; s++) begin : g_idle
    logic end_seen_q;
    logic [SettleWidth-1:0] settle_q;
    logic sent_q;
    logic marker_now;
    logic abort_done;
    logic det_done;

    assign marker_now = ag_res_abort_end_valid && ag_res_abort_end_slot == RSLOT_W'(s);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        end_seen_q <= 1'b0;
        settle_q <= '0;
      end else if (!slots_state[s].active || !slots_state[s].aborted) begin
        end_seen_q <= 1'b0;
        settle_q <= '0;
      end else if (marker_now) begin
        end_seen_q <= 1'b1;
        settle_q   <= '0;
      end else if (end_seen_q && settle_q != SettleWidth'(AbortSettle)) begin
        settle_q <= settle_q + 1'b1;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        sent_q <= 1'b0;
      end else if (!slots_state[s].active) begin
        sent_q <= 1'b0;
      end else if (idle_free && idle_pick_idx == RSLOT_W'(s)) begin
        sent_q <= 1'b1;
      end
    end

    assign abort_done = slots_state[s].aborted && end_seen_q && !marker_now &&
        settle_q == SettleWidth'(AbortSettle);
    assign det_done = !slots_state[s].aborted && slots_state[s].det &&
        rd_res_term_avail[s] == '0 && !pop_now[s] && !pop_pending[s];
    assign idle_ready[s] = slots_state[s].active && rd_res_complete[s] && !sent_q &&
        (abort_done || det_done);
  end

  cnmp_prio_enc #(
      .N(RANK_SLOTS)
  ) u_idle_pick (
      .in_req   (idle_ready),
      .out_idx  (idle_pick_idx),
      .out_valid(idle_pick_valid)
  );

  // A chunk or term free of the same cycle goes first, the idle slot waits a cycle.
  assign idle_free = idle_pick_valid && !(last_s1 || pop_free_s1);

  // ACCUMULATOR READ, POP AND SLOT FREE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_rd_valid_q <= 1'b0;
      acc_rd_slot_q <= '0;
      acc_rd_word_q <= '0;
      free_valid_q <= 1'b0;
      free_slot_q <= '0;
      pop_valid_q <= 1'b0;
      pop_slot_q <= '0;
      pop_len_q <= '0;
    end else begin
      acc_rd_valid_q <= miss_s1;
      free_valid_q   <= last_s1 || pop_free_s1 || idle_free;
      pop_valid_q    <= pop_s1;
      if (miss_s1) begin
        acc_rd_slot_q <= slot_s1;
        acc_rd_word_q <= word_s1;
      end
      if (last_s1 || pop_free_s1) begin
        free_slot_q <= slot_s1;
      end else if (idle_free) begin
        free_slot_q <= idle_pick_idx;
      end
      if (pop_s1) begin
        pop_slot_q <= slot_s1;
        pop_len_q  <= chunks_s1;
      end
    end
  end

  assign res_rd_acc_rd_valid = acc_rd_valid_q;
  assign res_rd_acc_rd_slot = acc_rd_slot_q;
  assign res_rd_acc_rd_word = acc_rd_word_q;
  assign res_slots_free_valid = free_valid_q;
  assign res_slots_free_slot = free_slot_q;
  assign res_rd_term_pop_valid = pop_valid_q;
  assign res_rd_term_pop_slot = pop_slot_q;

  // RESPONSE PIPELINE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_q <= '0;
    end else begin
      rsp_q[2] <= '{valid: req_valid_s1_q, fold: chunk_ok_s1, hdr: hdr_s1};
      for (int i = 3; i <= LastStage; i++) begin
        rsp_q[i] <= rsp_q[i-1];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fold_ctl_q <= '0;
    end else begin
      fold_ctl_q[2] <= fold_ctl_s1;
      for (int i = 3; i <= FoldStage; i++) begin
        fold_ctl_q[i] <= fold_ctl_q[i-1];
      end
    end
  end

  // FOLD
  cnmp_rank_res_fold u_fold (
      .clk      (clk),
      .rst_n    (rst_n),
      .acc_valid(rd_res_acc_rd_valid),
      .acc_data (rd_res_acc_rd_data),
      .in_valid (rsp_q[FoldStage].valid && rsp_q[FoldStage].fold),
      .in_hit   (fold_ctl_q[FoldStage].hit),
      .in_half  (fold_ctl_q[FoldStage].half),
      .in_copies(fold_ctl_q[FoldStage].copies),
      .in_zero  (fold_ctl_q[FoldStage].zero),
      .in_rotate(fold_ctl_q[FoldStage].rotate),
      .out_valid(fold_out_valid),
      .out_sum  (fold_sum)
  );

  // RESPONSE REGISTER
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid_q <= 1'b0;
      rsp_hdr_q <= '0;
      rsp_payload_q <= '0;
    end else begin
      rsp_valid_q <= rsp_q[LastStage].valid;
      if (rsp_q[LastStage].valid) begin
        rsp_hdr_q <= rsp_q[LastStage].hdr;
        if (rsp_q[LastStage].hdr.rsp_type == RSP_STATUS) begin
          rsp_payload_q <= status_out;
        end else if (fold_out_valid) begin
          rsp_payload_q <= fold_sum;
        end else begin
          rsp_payload_q <= '0;
        end
      end
    end
  end

  assign rank_ctl_pkt_rsp_valid = rsp_valid_q;
  assign rank_ctl_pkt_rsp_hdr = rsp_hdr_q;
  assign rank_ctl_pkt_rsp_payload = rsp_payload_q;

endmodule
