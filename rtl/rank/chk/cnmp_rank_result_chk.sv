// Ordering, latency and readiness checks of the rank packet reads.
module cnmp_rank_result_chk
  import cnmp_pkg::*;
#(
    localparam int WordWidth = $clog2(ACC_WORDS_PER_COPY),
    localparam int StatusCountWidth = $clog2(PKT_RD_OUTSTANDING + 1),
    localparam int TermPosWidth = COPY_W + WordWidth + 1,
    localparam int ChunksWidth = CHUNK_W + 1
) (
    input logic clk,
    input logic rst_n,

    input logic        ctl_rank_pkt_rd_valid,
    input pkt_rd_req_t ctl_rank_pkt_rd_req,
    input logic        rank_ctl_pkt_rsp_valid,
    // verilator lint_off UNUSEDSIGNAL
    // The tags are checked by the testbench against its model.
    input rsp_hdr_t    rank_ctl_pkt_rsp_hdr,
    // verilator lint_on UNUSEDSIGNAL

    input slot_state_t [RANK_SLOTS-1:0]                   slots_state,
    input logic        [RANK_SLOTS-1:0]                   rd_res_complete,
    input logic        [RANK_SLOTS-1:0][TERM_COUNT_W-1:0] rd_res_term_avail,
    input logic        [RANK_SLOTS-1:0][TermPosWidth-1:0] rd_res_term_head,

    input logic                 res_rd_acc_rd_valid,
    input logic [WordWidth-1:0] res_rd_acc_rd_word,
    input logic                 rd_res_acc_rd_valid,
    input logic                 res_slots_free_valid,
    input logic [  RSLOT_W-1:0] res_slots_free_slot,

    input logic                   pop_valid_q,
    input logic [    RSLOT_W-1:0] pop_slot_q,
    input logic [ChunksWidth-1:0] pop_len_q,

    input logic                        status_push_s0,
    input logic                        status_ready,
    input logic                        status_valid,
    input logic [StatusCountWidth-1:0] status_count
);

  // Room for twice the allowed reads, so that an overrun is seen rather than wrapped.
  localparam int TrackDepth = 2 * PKT_RD_OUTSTANDING;
  localparam int TrackWidth = $clog2(TrackDepth);
  localparam int AgeWidth = 8;
  localparam int AccReadLatency = 3;

  typedef struct packed {
    rd_kind_e            kind;
    logic [RSLOT_W-1:0]  slot;
    logic [CHUNK_W-1:0]  chunk;
    logic                ready;   // slot had something to read at the request
    logic [AgeWidth-1:0] issued;
  } track_t;

  track_t track_q[TrackDepth];
  logic [TrackWidth-1:0] head_q;
  logic [TrackWidth-1:0] tail_q;
  logic [TrackWidth:0] count_q;
  logic [AgeWidth-1:0] now_q;
  track_t head;
  logic [AgeWidth-1:0] head_age;

  logic [RANK_SLOTS-1:0] slot_ready;
  logic prev_push_q;
  logic [TrackWidth-1:0] prev_tail_q;
  logic [RSLOT_W-1:0] prev_slot_q;

  logic pop_check_q;
  logic [RSLOT_W-1:0] pop_check_slot_q;
  logic [TermPosWidth-1:0] pop_check_head_q;
  logic [TERM_COUNT_W-1:0] pop_check_avail_q;

  for (genvar s = 0; s < RANK_SLOTS; s++) begin : g_ready
    assign slot_ready[s] = slots_state[s].active &&
        (slots_state[s].det ? rd_res_term_avail[s] != '0 : rd_res_complete[s]);
  end

  // REQUEST TRACKING
  // A slot counts as ready if it is ready in the request cycle or in the one after it, so the
  // check does not depend on which of the two the unit samples.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q <= '0;
      tail_q <= '0;
      count_q <= '0;
      now_q <= '0;
      prev_push_q <= 1'b0;
      prev_tail_q <= '0;
      prev_slot_q <= '0;
    end else begin
      now_q <= now_q + 1'b1;
      prev_push_q <= ctl_rank_pkt_rd_valid;
      prev_tail_q <= tail_q;
      prev_slot_q <= ctl_rank_pkt_rd_req.rank_slot;
      if (ctl_rank_pkt_rd_valid) begin
        tail_q <= tail_q + 1'b1;
      end
      if (rank_ctl_pkt_rsp_valid && count_q != '0) begin
        head_q <= head_q + 1'b1;
      end
      count_q <= count_q + (TrackWidth + 1)'(ctl_rank_pkt_rd_valid) -
          (TrackWidth + 1)'(rank_ctl_pkt_rsp_valid && count_q != '0);
    end
  end

  always_ff @(posedge clk) begin
    if (ctl_rank_pkt_rd_valid) begin
      track_q[tail_q] <= '{
          kind: ctl_rank_pkt_rd_req.kind,
          slot: ctl_rank_pkt_rd_req.rank_slot,
          chunk: ctl_rank_pkt_rd_req.chunk,
          ready: slot_ready[ctl_rank_pkt_rd_req.rank_slot],
          issued: now_q
      };
    end
    if (prev_push_q && slot_ready[prev_slot_q]) begin
      track_q[prev_tail_q].ready <= 1'b1;
    end
  end

  // The unit counts on the reduction applying a pop in the cycle it sees it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pop_check_q <= 1'b0;
      pop_check_slot_q <= '0;
      pop_check_head_q <= '0;
      pop_check_avail_q <= '0;
    end else begin
      pop_check_q <= pop_valid_q;
      pop_check_slot_q <= pop_slot_q;
      pop_check_head_q <= rd_res_term_head[pop_slot_q] + TermPosWidth'(pop_len_q);
      pop_check_avail_q <= rd_res_term_avail[pop_slot_q] - 1'b1;
    end
  end

  assign head = track_q[head_q];
  assign head_age = now_q - head.issued;

  // OUTSTANDING READS
  a_outstanding_max :
  assert property (@(posedge clk) disable iff (!rst_n) count_q <= (TrackWidth + 1)'(PKT_RD_OUTSTANDING));

  a_status_room :
  assert property (@(posedge clk) disable iff (!rst_n) status_push_s0 |-> status_ready);

  a_status_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      status_count <= StatusCountWidth'(PKT_RD_OUTSTANDING) && (status_valid == (status_count != '0)));

  // ORDER AND LATENCY
  a_rsp_has_request :
  assert property (@(posedge clk) disable iff (!rst_n) rank_ctl_pkt_rsp_valid |-> count_q != '0);

  a_rsp_within_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      count_q != '0 |-> head_age <= AgeWidth'(PKT_RD_LATENCY_MAX));

  a_rsp_status_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      rank_ctl_pkt_rsp_valid && head.kind == RD_STATUS |-> rank_ctl_pkt_rsp_hdr.rsp_type == RSP_STATUS);

  a_rsp_chunk_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      rank_ctl_pkt_rsp_valid && head.kind == RD_CHUNK |->
      rank_ctl_pkt_rsp_hdr.rank_slot == head.slot &&
      (rank_ctl_pkt_rsp_hdr.rsp_type == RSP_EMPTY ||
       (rank_ctl_pkt_rsp_hdr.rsp_type == RSP_CHUNK && rank_ctl_pkt_rsp_hdr.chunk == head.chunk)));

  // CHUNKS ONLY FROM READY SLOTS
  a_chunk_only_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      rank_ctl_pkt_rsp_valid && rank_ctl_pkt_rsp_hdr.rsp_type == RSP_CHUNK |-> head.ready);

  // ACCUMULATOR READS
  a_acc_data_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_rd_acc_rd_valid |-> ##AccReadLatency rd_res_acc_rd_valid);

  a_acc_data_requested :
  assert property (@(posedge clk) disable iff (!rst_n) rd_res_acc_rd_valid |-> $past(
      res_rd_acc_rd_valid, AccReadLatency
  ));

  a_acc_word_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_rd_acc_rd_valid |-> 32'(res_rd_acc_rd_word) < ACC_WORDS_PER_COPY);

  // TERM POPS
  a_pop_has_term :
  assert property (@(posedge clk) disable iff (!rst_n)
      pop_valid_q |-> rd_res_term_avail[pop_slot_q] != '0);

  a_pop_moves_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      pop_check_q |-> rd_res_term_head[pop_check_slot_q] == pop_check_head_q &&
      (rd_res_term_avail[pop_check_slot_q] == pop_check_avail_q ||
       rd_res_term_avail[pop_check_slot_q] == pop_check_avail_q + 1'b1));

  // SLOT FREE
  // A slot is freed by a chunk read two cycles earlier, or without a read as an aborted or
  // deterministic slot that completed.
  logic [1:0] chunk_rd_q;
  logic [1:0][RSLOT_W-1:0] chunk_slot_q;
  logic [RANK_SLOTS-1:0] complete_q;
  logic free_by_read;
  logic free_by_idle;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chunk_rd_q   <= '0;
      chunk_slot_q <= '0;
      complete_q   <= '0;
    end else begin
      chunk_rd_q <= {chunk_rd_q[0], ctl_rank_pkt_rd_valid && ctl_rank_pkt_rd_req.kind == RD_CHUNK};
      chunk_slot_q <= {chunk_slot_q[0], ctl_rank_pkt_rd_req.rank_slot};
      complete_q <= rd_res_complete;
    end
  end

  assign free_by_read = chunk_rd_q[1] && chunk_slot_q[1] == res_slots_free_slot;
  assign free_by_idle = slots_state[res_slots_free_slot].active &&
      (slots_state[res_slots_free_slot].aborted || slots_state[res_slots_free_slot].det) &&
      complete_q[res_slots_free_slot];

  a_free_is_chunk_read_or_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_slots_free_valid |-> free_by_read || free_by_idle);

endmodule
