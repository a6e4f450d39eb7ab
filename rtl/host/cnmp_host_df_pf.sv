// Prefetch streams of offsets, indices and weights in each tenant's buffer region.
module cnmp_host_df_pf
  import cnmp_pkg::*;
  import cnmp_host_df_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input host_tenant_cfg_t [NUM_TENANTS-1:0] regs_tenant_cfg,
    input df_desc_t         [NUM_TENANTS-1:0] rings_pf_desc,

    // CONTROL FROM THE ITEM BUILDER
    input logic                                 items_pf_start_valid,
    input logic [   TENANT_W-1:0]               items_pf_start_tenant,
    input logic                                 items_pf_restart_valid,
    input logic [   TENANT_W-1:0]               items_pf_restart_tenant,
    input logic [   OFFSET_W-1:0]               items_pf_restart_pos,
    input logic                                 items_pf_stop_valid,
    input logic [   TENANT_W-1:0]               items_pf_stop_tenant,
    input logic [ DF_STREAMS-1:0]               items_pf_consume,
    input logic [   TENANT_W-1:0]               items_pf_consume_tenant,
    input logic [NUM_TENANTS-1:0][OFFSET_W-1:0] items_pf_bag_end,

    // STREAM STATE TO THE ITEM BUILDER
    output logic [NUM_TENANTS-1:0][DF_STREAMS-1:0]               pf_items_ready,
    output logic [NUM_TENANTS-1:0][DF_STREAMS-1:0]               pf_items_error,
    output logic [NUM_TENANTS-1:0][DF_STREAMS-1:0][DF_ROW_W-1:0] pf_items_row,

    // READS
    output df_rd_req_t [NUM_TENANTS-1:0] pf_axi_req,
    input  logic                         axi_issue_valid,
    input  logic       [   TENANT_W-1:0] axi_issue_tenant,
    // verilator lint_off UNUSEDSIGNAL
    // Only the stream and length of an issued read and the event fields are used here.
    input  df_rd_req_t                   axi_issue_req,
    input  df_fill_t                     axi_pf_beat,
    // verilator lint_on UNUSEDSIGNAL
    input  df_fill_t                     axi_pf_pop,

    output logic [NUM_TENANTS-1:0] pf_tenant_busy
);

  typedef enum logic [1:0] {
    ST_STOP       = 2'd0,  // no reads, no data
    ST_RUN        = 2'd1,
    ST_FLUSH_STOP = 2'd2,  // waiting for reads to drain, then stop
    ST_FLUSH_RUN  = 2'd3   // waiting for reads to drain, then run from line_q
  } stream_state_e;

  typedef struct packed {
    stream_state_e state;
    logic [DF_LINE_W-1:0] line;  // next line to read
    logic [DF_LINE_W-1:0] end_line;  // first line not to read
    logic [DF_ROW_W-1:0] issue_row;
    logic [DF_ROW_W-1:0] consume_row;
    logic [DF_CNT_W-1:0] reserved;  // rows reserved and not consumed
    logic [DF_CNT_W-1:0] filled;  // rows readable in order and not consumed
    logic [DF_OUT_W-1:0] outstanding;
    logic error;
    df_ring_t ring;
  } stream_t;

  stream_t [NUM_TENANTS-1:0][DF_STREAMS-1:0] stream_q;
  logic [NUM_TENANTS-1:0][OFFSET_W-1:0] frontier_q;
  logic [NUM_TENANTS-1:0][DF_WORD_W-1:0] final_word_q;  // word of the last offset entry
  df_rd_req_t [NUM_TENANTS-1:0] req_q;

  // RING GEOMETRY
  // Even lines of the region form the index ring in bank 0 and odd lines the offset and
  // weight rings in bank 1, so an index line and a weight line can be read together.
  function automatic void geometry(input logic [DF_PF_LINES_W-1:0] base,
                                   input logic [DF_PF_LINES_W-1:0] size, input logic weighted,
                                   output df_ring_t idx_ring, output df_ring_t off_ring,
                                   output df_ring_t wgt_ring);
    logic [DF_PF_LINES_W:0] first_even;
    logic [DF_PF_LINES_W:0] end_even;
    logic [DF_PF_LINES_W:0] first_odd;
    logic [DF_PF_LINES_W:0] end_odd;
    logic [DF_CNT_W-1:0] odd_rows;
    logic [DF_CNT_W-1:0] off_rows;
    first_even = ({1'b0, base} + 1'b1) >> 1;
    end_even = ({1'b0, base} + {1'b0, size} + 1'b1) >> 1;
    first_odd = {1'b0, base} >> 1;
    end_odd = ({1'b0, base} + {1'b0, size}) >> 1;
    odd_rows = DF_CNT_W'(end_odd - first_odd);
    off_rows = weighted ? ((odd_rows >> 2) == '0 ? DF_CNT_W'(1) : odd_rows >> 2) : odd_rows;
    idx_ring.lo = DF_ROW_W'(first_even);
    idx_ring.size = DF_CNT_W'(end_even - first_even);
    idx_ring.hi = DF_ROW_W'(end_even - 1'b1);
    off_ring.lo = DF_ROW_W'(first_odd);
    off_ring.size = off_rows;
    off_ring.hi = DF_ROW_W'(first_odd + off_rows - 1'b1);
    wgt_ring.lo = DF_ROW_W'(first_odd + off_rows);
    wgt_ring.size = odd_rows - off_rows;
    wgt_ring.hi = DF_ROW_W'(end_odd - 1'b1);
  endfunction

  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [DF_ROW_W-1:0] ring_advance(
      input logic [DF_ROW_W-1:0] row, input logic [DF_BEATS_W-1:0] count, input df_ring_t ring);
    logic [DF_ROW_W:0] sum;
    sum = {1'b0, row} + (DF_ROW_W + 1)'(count);
    if (sum > {1'b0, ring.hi}) begin
      sum = sum - (DF_ROW_W + 1)'(ring.size);
    end
    ring_advance = DF_ROW_W'(sum);
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic logic [DF_LINE_W-1:0] line_of(input logic [AXI_ADDR_W-1:0] base,
                                                   input logic [OFFSET_W-1:0] entries);
    // verilator lint_off UNUSEDSIGNAL
    logic [AXI_ADDR_W-1:0] addr;
    // verilator lint_on UNUSEDSIGNAL
    addr = base + {{(AXI_ADDR_W - OFFSET_W - 2) {1'b0}}, entries, 2'b00};
    line_of = addr[AXI_ADDR_W-1:6];
  endfunction

  function automatic logic [DF_LINE_W-1:0] end_line_of(input logic [AXI_ADDR_W-1:0] base,
                                                       input logic [OFFSET_W:0] entries);
    // verilator lint_off UNUSEDSIGNAL
    logic [AXI_ADDR_W-1:0] addr;
    // verilator lint_on UNUSEDSIGNAL
    addr = base + {{(AXI_ADDR_W - OFFSET_W - 3) {1'b0}}, entries, 2'b00} + AXI_ADDR_W'(63);
    end_line_of = addr[AXI_ADDR_W-1:6];
  endfunction

  // READ REQUESTS
  // Requests are registered, and the arbiter skips a tenant in the cycle after its issue.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_q <= '0;
    end else begin
      for (int t = 0; t < NUM_TENANTS; t++) begin
        df_rd_req_t req;
        req = '0;
        for (int p = DF_STREAMS - 1; p >= 0; p--) begin
          // Priority order offsets, weights, indices: the later assignment wins.
          int s;
          // verilator lint_off UNUSEDSIGNAL
          stream_t st;
          // verilator lint_on UNUSEDSIGNAL
          logic [DF_LINE_W-1:0] left;
          logic [DF_BEATS_W-1:0] left_beats;
          logic [DF_CNT_W-1:0] free;
          logic [DF_BEATS_W-1:0] page_beats;
          logic [DF_BEATS_W-1:0] beats;
          logic [DF_BEATS_W-1:0] batch;
          s = (p == 0) ? int'(STREAM_OFF) : (p == 1) ? int'(STREAM_WGT) : int'(STREAM_IDX);
          st = stream_q[t][s];
          left = (st.end_line > st.line) ? st.end_line - st.line : '0;
          left_beats = (left > DF_LINE_W'(DF_BEATS_MAX)) ? DF_BEATS_W'(DF_BEATS_MAX) :
              DF_BEATS_W'(left);
          free = st.ring.size - st.reserved;
          page_beats = DF_BEATS_W'(DF_BEATS_MAX) - DF_BEATS_W'(st.line[5:0]);
          beats = left_beats;
          if (page_beats < beats) beats = page_beats;
          // A nearly full ring waits for a batch of lines, at most half the ring.
          batch = beats;
          if (batch > DF_BEATS_W'(DF_BATCH_LINES)) batch = DF_BEATS_W'(DF_BATCH_LINES);
          if (DF_CNT_W'(batch) > (st.ring.size >> 1)) begin
            batch = (st.ring.size >> 1) == '0 ? DF_BEATS_W'(1) : DF_BEATS_W'(st.ring.size >> 1);
          end
          if (free < DF_CNT_W'(beats)) beats = DF_BEATS_W'(free);
          if (st.state == ST_RUN && !st.error && !regs_tenant_cfg[t].teardown &&
              beats != '0 && beats >= batch) begin
            req.valid = 1'b1;
            req.stream = df_stream_e'(s);
            req.slot = 1'b0;
            req.line = st.line;
            req.beats = beats;
            req.row = st.issue_row;
            req.ring = st.ring;
            req.last_word = (st.line + DF_LINE_W'(beats) == st.end_line) ? final_word_q[t] :
                DF_WORD_W'(DF_WORDS - 1);
          end
        end
        req_q[t] <= req;
      end
    end
  end

  assign pf_axi_req = req_q;

  // STREAM STATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int t = 0; t < NUM_TENANTS; t++) begin
        stream_q[t] <= '0;
      end
      frontier_q   <= '0;
      final_word_q <= '0;
    end else begin
      for (int t = 0; t < NUM_TENANTS; t++) begin
        // verilator lint_off UNUSEDSIGNAL
        df_desc_t desc;
        // verilator lint_on UNUSEDSIGNAL
        logic weighted;
        logic [OFFSET_W-1:0] limit;
        df_ring_t idx_ring;
        df_ring_t off_ring;
        df_ring_t wgt_ring;
        logic drained;
        desc = rings_pf_desc[t];
        weighted = desc.op == OP_WSUM;
        geometry(regs_tenant_cfg[t].pf_base, regs_tenant_cfg[t].pf_size, weighted, idx_ring,
                 off_ring, wgt_ring);
        limit   = (frontier_q[t] > items_pf_bag_end[t]) ? frontier_q[t] : items_pf_bag_end[t];

        // The offset and weight rings share bank 1 and move between descriptors, so a
        // stream restarts only once no read of any stream of the tenant can still land.
        drained = !(axi_issue_valid && int'(axi_issue_tenant) == t);
        for (int s = 0; s < DF_STREAMS; s++) begin
          drained = drained && stream_q[t][s].outstanding == '0;
        end

        for (int s = 0; s < DF_STREAMS; s++) begin
          stream_t st;
          logic issue_here;
          logic retire_here;
          logic beat_here;
          logic pop_here;
          st = stream_q[t][s];
          issue_here = axi_issue_valid && int'(axi_issue_tenant) == t &&
              int'(axi_issue_req.stream) == s;
          beat_here = axi_pf_beat.valid && int'(axi_pf_beat.tenant) == t &&
              int'(axi_pf_beat.stream) == s;
          pop_here = axi_pf_pop.valid && int'(axi_pf_pop.tenant) == t &&
              int'(axi_pf_pop.stream) == s;
          retire_here = pop_here && axi_pf_pop.retire;

          // Reads, where a stale request issued during a drain leaves the restart line alone
          if (issue_here && st.state == ST_RUN) begin
            st.line = st.line + DF_LINE_W'(axi_issue_req.beats);
            st.reserved = st.reserved + DF_CNT_W'(axi_issue_req.beats);
            st.issue_row = ring_advance(st.issue_row, axi_issue_req.beats, st.ring);
          end
          st.outstanding = st.outstanding + DF_OUT_W'(issue_here) - DF_OUT_W'(retire_here);

          // Fill, counted only while running and only up to the first failed line, so no
          // line past an error becomes readable
          if (st.state == ST_RUN && !st.error) begin
            if (beat_here) begin
              st.filled = st.filled + DF_CNT_W'(axi_pf_beat.count);
              st.error  = st.error || axi_pf_beat.error;
            end
            if (pop_here) begin
              st.filled = st.filled + DF_CNT_W'(axi_pf_pop.count);
              st.error  = st.error || axi_pf_pop.error;
            end
          end

          // Consume
          if (items_pf_consume[s] && int'(items_pf_consume_tenant) == t) begin
            st.filled = st.filled - 1'b1;
            st.reserved = st.reserved - 1'b1;
            st.consume_row = ring_advance(st.consume_row, DF_BEATS_W'(1), st.ring);
          end

          // Limits of the index and weight streams
          if (s == int'(STREAM_IDX)) begin
            st.end_line = end_line_of(desc.idx_ptr, {1'b0, limit});
          end else if (s == int'(STREAM_WGT)) begin
            st.end_line = end_line_of(desc.wgt_ptr, {1'b0, limit});
          end

          // Drain, then reset the ring
          if ((st.state == ST_FLUSH_RUN || st.state == ST_FLUSH_STOP) && drained) begin
            st.state = (st.state == ST_FLUSH_RUN) ? ST_RUN : ST_STOP;
            st.reserved = '0;
            st.filled = '0;
            st.error = 1'b0;
            st.issue_row = st.ring.lo;
            st.consume_row = st.ring.lo;
          end

          // Descriptor start: offsets run, indices and weights wait for their first bag
          if (items_pf_start_valid && int'(items_pf_start_tenant) == t) begin
            if (s == int'(STREAM_OFF)) begin
              st.state = ST_FLUSH_RUN;
              st.ring = off_ring;
              st.line = line_of(desc.off_ptr, '0);
              st.end_line = end_line_of(desc.off_ptr, {1'b0, desc.bags} + 1'b1);
            end else begin
              st.state = ST_FLUSH_STOP;
              st.ring  = (s == int'(STREAM_IDX)) ? idx_ring : wgt_ring;
            end
          end

          // Restart at an index position
          if (items_pf_restart_valid && int'(items_pf_restart_tenant) == t) begin
            if (s == int'(STREAM_IDX)) begin
              st.state = ST_FLUSH_RUN;
              st.line  = line_of(desc.idx_ptr, items_pf_restart_pos);
            end else if (s == int'(STREAM_WGT) && weighted) begin
              st.state = ST_FLUSH_RUN;
              st.line  = line_of(desc.wgt_ptr, items_pf_restart_pos);
            end
          end

          if (items_pf_stop_valid && int'(items_pf_stop_tenant) == t) begin
            st.state = ST_FLUSH_STOP;
          end

          stream_q[t][s] <= st;
        end

        // Offsets frontier, held at a failed line, because a later read of the stream would
        // move it past offsets that never became readable
        if (items_pf_start_valid && int'(items_pf_start_tenant) == t) begin
          frontier_q[t]   <= '0;
          final_word_q[t] <= DF_WORD_W'(desc.off_ptr[5:2] + desc.bags[DF_WORD_W-1:0]);
        end else if (stream_q[t][STREAM_OFF].state == ST_RUN &&
                     !stream_q[t][STREAM_OFF].error) begin
          if (axi_pf_beat.frontier_valid && int'(axi_pf_beat.tenant) == t) begin
            frontier_q[t] <= axi_pf_beat.frontier;
          end else if (axi_pf_pop.frontier_valid && int'(axi_pf_pop.tenant) == t) begin
            frontier_q[t] <= axi_pf_pop.frontier;
          end
        end
      end
    end
  end

  // STREAM STATE OUT
  always_comb begin
    for (int t = 0; t < NUM_TENANTS; t++) begin
      pf_tenant_busy[t] = 1'b0;
      for (int s = 0; s < DF_STREAMS; s++) begin
        pf_items_ready[t][s] = stream_q[t][s].state == ST_RUN && stream_q[t][s].filled != '0;
        pf_items_error[t][s] = stream_q[t][s].state == ST_RUN && stream_q[t][s].filled == '0 &&
            stream_q[t][s].error;
        pf_items_row[t][s] = stream_q[t][s].consume_row;
        pf_tenant_busy[t] = pf_tenant_busy[t] || stream_q[t][s].outstanding != '0;
      end
    end
  end

endmodule
