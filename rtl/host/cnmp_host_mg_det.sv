// Deterministic merge order: per-tenant order trace, bag lists and term grants in index order.
module cnmp_host_mg_det
  import cnmp_pkg::*;
  import cnmp_host_mg_pkg::*;
#(
    localparam int TraceLanes = 4
) (
    input logic clk,
    input logic rst_n,

    // ORDER TRACE FROM THE SPLITTER
    input logic [TraceLanes-1:0]               sp_mg_trace_valid,
    // verilator lint_off UNUSEDSIGNAL
    // Every lane of a cycle belongs to one tenant, so lane 0 names it.
    input logic [TraceLanes-1:0][TENANT_W-1:0] sp_mg_trace_tenant,
    // verilator lint_on UNUSEDSIGNAL
    input logic [TraceLanes-1:0][  DEST_W-1:0] sp_mg_trace_dest,
    input logic [TraceLanes-1:0][ RSLOT_W-1:0] sp_mg_trace_slot,

    output logic [NUM_TENANTS-1:0] mg_sp_trace_full,

    // BAGS
    input logic                      slots_det_start_valid,
    input logic       [TENANT_W-1:0] slots_det_start_tenant,
    input logic       [ MSLOT_W-1:0] slots_det_start_slot,
    input logic                      slots_det_end_valid,
    input logic       [TENANT_W-1:0] slots_det_end_tenant,
    input logic       [ MSLOT_W-1:0] slots_det_end_slot,
    input logic [MERGE_SLOTS-1:0]    slots_det_cancel,  // bag aborted or stopped

    output logic               det_slots_pop_valid,
    output logic [MSLOT_W-1:0] det_slots_pop_slot,
    output logic               det_slots_pop_done,  // every term added, else skipped

    // CHUNK LANES, s1
    input  logic     [MG_LANES-1:0]             in_lane_valid_s1,
    input  logic     [MG_LANES-1:0][DEST_W-1:0] in_slots_source_s1,
    input  rsp_hdr_t [MG_LANES-1:0]             in_slots_hdr_s1,
    output logic     [MG_LANES-1:0]             det_slots_match_s1,
    input  logic     [MG_LANES-1:0]             slots_det_take_s1,
    input  logic     [MG_LANES-1:0]             slots_det_last_s1,

    // TERM GRANTS
    input  logic [NUM_DEST-1:0][RANK_SLOTS-1:0][TERM_COUNT_W-1:0] cp_mg_terms,
    output logic                                                  mg_cp_term_grant_valid,
    output logic [  DEST_W-1:0]                                   mg_cp_term_grant_dest,
    output logic [ RSLOT_W-1:0]                                   mg_cp_term_grant_slot
);

  localparam int TraceDepth = 1024;  // entries per tenant
  localparam int PosWidth = 11;  // trace position, twice the depth so that full is seen
  localparam int WordLanes = 8;  // entries per RAM word
  localparam int WordLaneWidth = 3;
  localparam int WordsPerTenant = TraceDepth / WordLanes;
  localparam int RamDepth = NUM_TENANTS * WordsPerTenant;
  localparam int RamAddrWidth = $clog2(RamDepth);
  localparam int CountWidth = MSLOT_W + 1;

  // The full flag leaves room for every index between splitter selection and the trace write.
  localparam int FullMargin = 64;

  typedef struct packed {
    logic [RSLOT_W-1:0] rank_slot;
    logic [DEST_W-1:0] dest;
  } entry_t;

  localparam int EntryWidth = $bits(entry_t);
  localparam int WordWidth = WordLanes * EntryWidth;

  // TRACE WRITE, one cycle after the splitter
  logic tw_valid_q;
  logic [TENANT_W-1:0] tw_tenant_q;
  logic [TraceLanes-1:0] tw_lane_q;
  entry_t [TraceLanes-1:0] tw_entry_q;
  logic end_valid_q;
  logic [TENANT_W-1:0] end_tenant_q;
  logic [MSLOT_W-1:0] end_slot_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tw_valid_q  <= 1'b0;
      tw_lane_q   <= '0;
      end_valid_q <= 1'b0;
    end else begin
      tw_valid_q  <= |sp_mg_trace_valid;
      tw_lane_q   <= sp_mg_trace_valid;
      end_valid_q <= slots_det_end_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (|sp_mg_trace_valid) begin
      tw_tenant_q <= sp_mg_trace_tenant[0];
      for (int l = 0; l < TraceLanes; l++) begin
        tw_entry_q[l] <= '{rank_slot: sp_mg_trace_slot[l], dest: sp_mg_trace_dest[l]};
      end
    end
    if (slots_det_end_valid) begin
      end_tenant_q <= slots_det_end_tenant;
      end_slot_q   <= slots_det_end_slot;
    end
  end

  // TENANT STATE
  logic [NUM_TENANTS-1:0][PosWidth-1:0] wpos_q;  // next position written
  logic [NUM_TENANTS-1:0][PosWidth-1:0] rpos_q;  // next position read
  entry_t [NUM_TENANTS-1:0][WordLanes-1:0] stage_q;  // word being filled
  logic [NUM_TENANTS-1:0] ent_valid_q;  // entry read, its term not yet granted
  entry_t [NUM_TENANTS-1:0] ent_q;
  logic [NUM_TENANTS-1:0] out_valid_q;  // term granted, chunks still due
  logic [NUM_TENANTS-1:0][DEST_W-1:0] out_dest_q;
  logic [NUM_TENANTS-1:0][CHUNK_W-1:0] out_chunk_q;
  logic [NUM_TENANTS-1:0][CountWidth-1:0] count_q;  // deterministic bags listed
  logic [NUM_TENANTS-1:0][MSLOT_W-1:0] head_q;
  logic [NUM_TENANTS-1:0][MSLOT_W-1:0] tail_q;

  // BAG LIST AND ENDS
  logic [MSLOT_W-1:0] next_q[MERGE_SLOTS];
  logic [PosWidth-1:0] end_pos_q[MERGE_SLOTS];
  logic [MERGE_SLOTS-1:0] ended_q;

  // TRACE WRITE
  // Entries go into the tenant's stage word, and a completed word is written to the RAM, so
  // the RAM never needs a write mask. Positions of the word being filled are read from the stage.
  logic [WordLaneWidth:0] tw_count;
  logic [PosWidth-2:0] tw_pos;  // position within the tenant's trace
  logic [WordLaneWidth:0] tw_fill;
  logic ram_we;
  logic [RamAddrWidth-1:0] ram_waddr;
  logic [WordWidth-1:0] ram_wdata;
  entry_t [WordLanes-1:0] tw_word;
  entry_t [WordLanes-1:0] tw_next_stage;

  always_comb begin
    tw_count = '0;
    for (int l = 0; l < TraceLanes; l++) begin
      tw_count = tw_count + (WordLaneWidth + 1)'(tw_lane_q[l]);
    end
    tw_pos = wpos_q[tw_tenant_q][PosWidth-2:0];
    tw_fill = (WordLaneWidth + 1)'(tw_pos[WordLaneWidth-1:0]) + tw_count;
    tw_word = stage_q[tw_tenant_q];
    tw_next_stage = stage_q[tw_tenant_q];
    for (int l = 0; l < TraceLanes; l++) begin
      logic [WordLaneWidth:0] place;
      place = (WordLaneWidth + 1)'(tw_pos[WordLaneWidth-1:0]) + (WordLaneWidth + 1)'(l);
      if (tw_lane_q[l]) begin
        if (!place[WordLaneWidth]) begin
          tw_word[place[WordLaneWidth-1:0]] = tw_entry_q[l];
          tw_next_stage[place[WordLaneWidth-1:0]] = tw_entry_q[l];
        end else begin
          tw_next_stage[place[WordLaneWidth-1:0]] = tw_entry_q[l];
        end
      end
    end
    ram_we = tw_valid_q && tw_fill[WordLaneWidth];
    ram_waddr = {tw_tenant_q, tw_pos[PosWidth-2:WordLaneWidth]};
    ram_wdata = tw_word;
  end

  // TRACE RAM
  logic ram_re;
  logic [RamAddrWidth-1:0] ram_raddr;
  logic [WordWidth-1:0] ram_rdata;

  cnmp_ram_1r1w #(
      .WIDTH(WordWidth),
      .DEPTH(RamDepth)
  ) u_trace (
      .clk      (clk),
      .in_re    (ram_re),
      .in_raddr (ram_raddr),
      .out_rdata(ram_rdata),
      .in_we    (ram_we),
      .in_waddr (ram_waddr),
      .in_wdata (ram_wdata)
  );

  // HEAD BAGS
  logic [NUM_TENANTS-1:0] head_valid;
  logic [NUM_TENANTS-1:0] head_cancel;
  logic [NUM_TENANTS-1:0] head_ended;
  logic [NUM_TENANTS-1:0][PosWidth-1:0] head_end_pos;
  logic [NUM_TENANTS-1:0] rd_pend_q;  // entry read issued, data in the next cycle
  logic [NUM_TENANTS-1:0] read_req;
  logic [NUM_TENANTS-1:0] grant_req;
  logic [NUM_TENANTS-1:0] pop_req;
  logic [NUM_TENANTS-1:0] term_ready;

  // Nonzero term counts, registered. A grant lowers its count before this tenant can ask for
  // the same rank slot again, because the term's chunks have to arrive first.
  logic [NUM_DEST-1:0][RANK_SLOTS-1:0] terms_nz_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      terms_nz_q <= '0;
    end else begin
      for (int d = 0; d < NUM_DEST; d++) begin
        for (int s = 0; s < RANK_SLOTS; s++) begin
          terms_nz_q[d][s] <= cp_mg_terms[d][s] != '0;
        end
      end
    end
  end

  always_comb begin
    for (int t = 0; t < NUM_TENANTS; t++) begin
      logic [PosWidth-1:0] limit;
      head_valid[t] = count_q[t] != '0;
      head_cancel[t] = head_valid[t] && slots_det_cancel[head_q[t]];
      head_ended[t] = head_valid[t] && ended_q[head_q[t]];
      head_end_pos[t] = end_pos_q[head_q[t]];
      limit = head_ended[t] ? head_end_pos[t] : wpos_q[t];
      read_req[t] = head_valid[t] && !head_cancel[t] && !ent_valid_q[t] && !rd_pend_q[t] &&
          rpos_q[t] != limit;
      term_ready[t] = terms_nz_q[ent_q[t].dest][ent_q[t].rank_slot];
      grant_req[t] = head_valid[t] && !head_cancel[t] && ent_valid_q[t] && !out_valid_q[t] &&
          term_ready[t];
      pop_req[t] = head_ended[t] && !rd_pend_q[t] && (head_cancel[t] ||
          (rpos_q[t] == head_end_pos[t] && !ent_valid_q[t] && !out_valid_q[t]));
    end
  end

  // ENTRY READS
  // verilator lint_off UNUSEDSIGNAL
  logic [NUM_TENANTS-1:0] read_grant;
  logic [NUM_TENANTS-1:0] term_grant;
  logic [NUM_TENANTS-1:0] pop_grant;
  // verilator lint_on UNUSEDSIGNAL
  logic [TENANT_W-1:0] read_idx;
  logic read_any;
  logic [TENANT_W-1:0] grant_idx;
  logic grant_any;
  logic [TENANT_W-1:0] pop_idx;
  logic pop_any;

  cnmp_arb_rr #(
      .N(NUM_TENANTS)
  ) u_read_arb (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_req       (read_req),
      .in_advance   (read_any),
      .out_grant    (read_grant),
      .out_grant_idx(read_idx),
      .out_valid    (read_any)
  );

  logic [PosWidth-1:0] read_pos;
  logic read_stage;
  logic rd_valid_q;
  logic [TENANT_W-1:0] rd_tenant_q;
  logic rd_stage_q;
  logic [WordLaneWidth-1:0] rd_lane_q;
  entry_t rd_stage_entry_q;
  entry_t rd_entry;

  assign read_pos = rpos_q[read_idx];
  assign read_stage = read_pos[PosWidth-1:WordLaneWidth] == wpos_q[read_idx][PosWidth-1:WordLaneWidth];
  assign ram_re = read_any && !read_stage;
  assign ram_raddr = {read_idx, read_pos[PosWidth-2:WordLaneWidth]};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid_q <= 1'b0;
    end else begin
      rd_valid_q <= read_any;
    end
  end

  always_ff @(posedge clk) begin
    if (read_any) begin
      rd_tenant_q <= read_idx;
      rd_stage_q <= read_stage;
      rd_lane_q <= read_pos[WordLaneWidth-1:0];
      rd_stage_entry_q <= stage_q[read_idx][read_pos[WordLaneWidth-1:0]];
    end
  end

  always_comb begin
    entry_t [WordLanes-1:0] word;
    word = ram_rdata;
    rd_entry = rd_stage_q ? rd_stage_entry_q : word[rd_lane_q];
  end

  // TERM GRANTS
  cnmp_arb_rr #(
      .N(NUM_TENANTS)
  ) u_grant_arb (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_req       (grant_req),
      .in_advance   (grant_any),
      .out_grant    (term_grant),
      .out_grant_idx(grant_idx),
      .out_valid    (grant_any)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mg_cp_term_grant_valid <= 1'b0;
      mg_cp_term_grant_dest  <= '0;
      mg_cp_term_grant_slot  <= '0;
    end else begin
      mg_cp_term_grant_valid <= grant_any;
      if (grant_any) begin
        mg_cp_term_grant_dest <= ent_q[grant_idx].dest;
        mg_cp_term_grant_slot <= ent_q[grant_idx].rank_slot;
      end
    end
  end

  // HEAD POPS
  cnmp_arb_rr #(
      .N(NUM_TENANTS)
  ) u_pop_arb (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_req       (pop_req),
      .in_advance   (pop_any),
      .out_grant    (pop_grant),
      .out_grant_idx(pop_idx),
      .out_valid    (pop_any)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      det_slots_pop_valid <= 1'b0;
      det_slots_pop_slot  <= '0;
      det_slots_pop_done  <= 1'b0;
    end else begin
      det_slots_pop_valid <= pop_any;
      if (pop_any) begin
        det_slots_pop_slot <= head_q[pop_idx];
        det_slots_pop_done <= !head_cancel[pop_idx];
      end
    end
  end

  // CHUNK MATCH
  // Only the head bag of a tenant has a term granted, and it comes from one source, so at
  // most one lane of a cycle matches a tenant.
  always_comb begin
    for (int l = 0; l < MG_LANES; l++) begin
      logic [TENANT_W-1:0] t;
      t = in_slots_hdr_s1[l].tenant;
      det_slots_match_s1[l] = in_lane_valid_s1[l] && in_slots_hdr_s1[l].term &&
          out_valid_q[t] && head_valid[t] && head_q[t] == in_slots_hdr_s1[l].merge_slot &&
          out_dest_q[t] == in_slots_source_s1[l] && out_chunk_q[t] == in_slots_hdr_s1[l].chunk;
    end
  end

  // TENANT STATE UPDATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wpos_q <= '0;
      rpos_q <= '0;
      ent_valid_q <= '0;
      ent_q <= '0;
      out_valid_q <= '0;
      out_dest_q <= '0;
      out_chunk_q <= '0;
      rd_pend_q <= '0;
      count_q <= '0;
      head_q <= '0;
      tail_q <= '0;
    end else begin
      for (int t = 0; t < NUM_TENANTS; t++) begin
        logic push;
        logic pop;
        logic rd_back;
        push = slots_det_start_valid && int'(slots_det_start_tenant) == t;
        pop = pop_any && int'(pop_idx) == t;
        rd_back = rd_valid_q && int'(rd_tenant_q) == t;

        // Trace positions
        if (tw_valid_q && int'(tw_tenant_q) == t) begin
          wpos_q[t] <= wpos_q[t] + PosWidth'(tw_count);
        end
        if (read_any && int'(read_idx) == t) begin
          rd_pend_q[t] <= 1'b1;
          rpos_q[t] <= rpos_q[t] + 1'b1;
        end else if (rd_back) begin
          rd_pend_q[t] <= 1'b0;
        end

        // A cancelled head bag skips what it has in the trace, and goes on skipping until its
        // end is known, so that the splitter is never held back by a full trace.
        if (head_cancel[t]) begin
          ent_valid_q[t] <= 1'b0;
          out_valid_q[t] <= 1'b0;
          rpos_q[t] <= pop ? head_end_pos[t] : head_ended[t] ? head_end_pos[t] : wpos_q[t];
        end else begin
          if (rd_back) begin
            ent_valid_q[t] <= 1'b1;
            ent_q[t] <= rd_entry;
          end
          if (grant_any && int'(grant_idx) == t) begin
            ent_valid_q[t] <= 1'b0;
            out_valid_q[t] <= 1'b1;
            out_dest_q[t]  <= ent_q[t].dest;
            out_chunk_q[t] <= '0;
          end
          for (int l = 0; l < MG_LANES; l++) begin
            if (slots_det_take_s1[l] && det_slots_match_s1[l] &&
                int'(in_slots_hdr_s1[l].tenant) == t) begin
              out_chunk_q[t] <= out_chunk_q[t] + 1'b1;
              if (slots_det_last_s1[l]) begin
                out_valid_q[t] <= 1'b0;
              end
            end
          end
        end

        // Bag list
        if (push || pop) begin
          count_q[t] <= count_q[t] + CountWidth'(push) - CountWidth'(pop);
        end
        if (push) begin
          tail_q[t] <= slots_det_start_slot;
        end
        if (pop) begin
          head_q[t] <= (count_q[t] == CountWidth'(1)) ? slots_det_start_slot : next_q[head_q[t]];
        end else if (push && count_q[t] == '0) begin
          head_q[t] <= slots_det_start_slot;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (tw_valid_q) begin
      stage_q[tw_tenant_q] <= tw_next_stage;
    end
    if (slots_det_start_valid && count_q[slots_det_start_tenant] != '0) begin
      next_q[tail_q[slots_det_start_tenant]] <= slots_det_start_slot;
    end
  end

  // The end position includes every entry written before the end, because the trace and the
  // end are both delayed by one cycle and the splitter sends no row in a bag-end cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ended_q <= '0;
    end else begin
      if (slots_det_start_valid) begin
        ended_q[slots_det_start_slot] <= 1'b0;
      end
      if (end_valid_q) begin
        ended_q[end_slot_q] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (end_valid_q) begin
      end_pos_q[end_slot_q] <= wpos_q[end_tenant_q] +
          ((tw_valid_q && tw_tenant_q == end_tenant_q) ? PosWidth'(tw_count) : '0);
    end
  end

  // TRACE SPACE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mg_sp_trace_full <= '0;
    end else begin
      for (int t = 0; t < NUM_TENANTS; t++) begin
        mg_sp_trace_full[t] <= (wpos_q[t] - rpos_q[t]) >= PosWidth'(TraceDepth - FullMargin);
      end
    end
  end

endmodule
