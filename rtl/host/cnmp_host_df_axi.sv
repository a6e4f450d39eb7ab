// Descriptor fetch AXI reads: tenant arbitration, read IDs, read return and in-order fill.
module cnmp_host_df_axi
  import cnmp_pkg::*;
  import cnmp_host_df_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input host_tenant_cfg_t [NUM_TENANTS-1:0] regs_tenant_cfg,

    // REQUESTS
    input  df_rd_req_t [NUM_TENANTS-1:0] rings_axi_req,
    input  df_rd_req_t [NUM_TENANTS-1:0] pf_axi_req,
    output logic                         axi_issue_valid,
    output logic       [   TENANT_W-1:0] axi_issue_tenant,
    output df_rd_req_t                   axi_issue_req,

    // AXI4 READ
    output logic [  AXI_ID_W-1:0] m_axi_arid,
    output logic [AXI_ADDR_W-1:0] m_axi_araddr,
    output logic [           7:0] m_axi_arlen,
    output logic [           2:0] m_axi_arsize,
    output logic [           1:0] m_axi_arburst,
    output logic                  m_axi_arvalid,
    input  logic                  m_axi_arready,
    // verilator lint_off UNUSEDSIGNAL
    // IDs above 31 are never issued, and a read ends on its counted last beat.
    input  logic [  AXI_ID_W-1:0] m_axi_rid,
    input  logic [AXI_DATA_W-1:0] m_axi_rdata,
    input  logic [           1:0] m_axi_rresp,
    input  logic                  m_axi_rlast,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                  m_axi_rvalid,
    output logic                  m_axi_rready,

    // PREFETCH BUFFER WRITE
    output logic                  axi_ram_we,
    output logic                  axi_ram_bank,
    output logic [  DF_ROW_W-1:0] axi_ram_row,
    output logic [AXI_DATA_W-1:0] axi_ram_wdata,

    // DESCRIPTOR RETURN
    output logic                  axi_rings_desc_valid,
    output logic [  TENANT_W-1:0] axi_rings_desc_tenant,
    output logic                  axi_rings_desc_slot,
    output logic                  axi_rings_desc_error,
    output logic [AXI_DATA_W-1:0] axi_rings_desc_data,

    // STREAM FILL
    output df_fill_t axi_pf_beat,
    output df_fill_t axi_pf_pop,

    output logic [NUM_TENANTS-1:0] axi_tenant_busy
);

  localparam logic [2:0] SizeLine = 3'd6;
  localparam logic [1:0] BurstIncr = 2'b01;
  localparam logic [1:0] RespOkay = 2'b00;

  typedef struct packed {
    logic [TENANT_W-1:0] tenant;
    df_stream_e stream;
    logic slot;
    logic [DF_ROW_W-1:0] row;  // row of the next beat
    df_ring_t ring;
    logic [DF_BEATS_W-1:0] beats;
    logic [DF_BEATS_W-1:0] seen;  // beats returned
    logic [DF_BEATS_W-1:0] good;  // beats returned before the first error
    logic error;
    logic [DF_WORD_W-1:0] last_word;
    logic [OFFSET_W-1:0] last_value;  // offsets: last entry of the latest good beat
    logic [DF_ID_W-1:0] next;  // next read of the same stream
    logic has_next;
  } df_ctx_t;

  // CONTEXTS
  df_ctx_t [DF_IDS-1:0] ctx_q;
  logic [DF_IDS-1:0] busy_q;  // ID holds a read
  logic [DF_IDS-1:0] done_q;  // every beat returned
  logic [DF_IDS-1:0] head_q;  // oldest read of its stream
  logic [NUM_TENANTS-1:0][DF_STREAMS-1:0][DF_ID_W-1:0] tail_q;
  logic [NUM_TENANTS-1:0][DF_STREAMS-1:0] listed_q;
  logic [NUM_TENANTS-1:0][DF_OUT_W-1:0] outstanding_q;
  logic [NUM_TENANTS-1:0] issued_q;  // tenant issued last cycle, its request is stale

  // AR REGISTER
  logic ar_valid_q;
  logic [DF_ID_W-1:0] ar_id_q;
  logic [DF_LINE_W-1:0] ar_line_q;
  logic [DF_BEATS_W-1:0] ar_beats_q;

  // R STAGE
  logic r_valid_q;
  logic [DF_ID_W-1:0] r_id_q;
  logic [AXI_DATA_W-1:0] r_data_q;
  logic r_ok_q;

  // ARBITRATION
  logic [NUM_TENANTS-1:0] arb_req;
  logic [NUM_TENANTS-1:0][WEIGHT_W-1:0] arb_weight;
  logic [NUM_TENANTS-1:0] arb_grant;
  logic [TENANT_W-1:0] arb_idx;
  logic arb_valid;
  logic [DF_ID_W-1:0] free_idx;
  logic free_any;
  logic ar_room;
  logic issue;
  df_rd_req_t issue_req;

  always_comb begin
    for (int t = 0; t < NUM_TENANTS; t++) begin
      arb_req[t] = (rings_axi_req[t].valid || pf_axi_req[t].valid) && !issued_q[t] &&
          ({1'b0, outstanding_q[t]} < {1'b0, regs_tenant_cfg[t].axi_rd_cap});
      arb_weight[t] = regs_tenant_cfg[t].weight;
    end
  end

  cnmp_arb_wrr #(
      .N       (NUM_TENANTS),
      .WEIGHT_W(WEIGHT_W)
  ) u_arb (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_req       (arb_req),
      .in_weight    (arb_weight),
      .in_advance   (issue),
      .out_grant    (arb_grant),
      .out_grant_idx(arb_idx),
      .out_valid    (arb_valid)
  );

  cnmp_prio_enc #(
      .N(DF_IDS)
  ) u_free_enc (
      .in_req   (~busy_q),
      .out_idx  (free_idx),
      .out_valid(free_any)
  );

  assign ar_room = !ar_valid_q || m_axi_arready;
  assign issue = arb_valid && free_any && ar_room;
  assign issue_req = rings_axi_req[arb_idx].valid ? rings_axi_req[arb_idx] : pf_axi_req[arb_idx];

  assign axi_issue_valid = issue;
  assign axi_issue_tenant = arb_idx;
  assign axi_issue_req = issue_req;

  // AR CHANNEL
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_valid_q <= 1'b0;
      ar_id_q <= '0;
      ar_line_q <= '0;
      ar_beats_q <= '0;
    end else if (ar_room) begin
      ar_valid_q <= issue;
      if (issue) begin
        ar_id_q <= free_idx;
        ar_line_q <= issue_req.line;
        ar_beats_q <= issue_req.beats;
      end
    end
  end

  assign m_axi_arvalid = ar_valid_q;
  assign m_axi_arid = AXI_ID_W'(ar_id_q);
  assign m_axi_araddr = {ar_line_q, 6'd0};
  assign m_axi_arlen = 8'(ar_beats_q - 1'b1);
  assign m_axi_arsize = SizeLine;
  assign m_axi_arburst = BurstIncr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued_q <= '0;
    end else begin
      issued_q <= issue ? arb_grant : '0;
    end
  end

  // R STAGE
  // Every read has its rows reserved at issue, so R is never held back.
  assign m_axi_rready = 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_valid_q <= 1'b0;
      r_id_q <= '0;
      r_ok_q <= 1'b0;
    end else begin
      r_valid_q <= m_axi_rvalid;
      if (m_axi_rvalid) begin
        r_id_q <= m_axi_rid[DF_ID_W-1:0];
        r_ok_q <= m_axi_rresp == RespOkay;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (m_axi_rvalid) begin
      r_data_q <= m_axi_rdata;
    end
  end

  // READ RETURN
  // verilator lint_off UNUSEDSIGNAL
  df_ctx_t r_ctx;
  // verilator lint_on UNUSEDSIGNAL
  logic r_live;
  logic r_desc;
  logic r_good;
  logic r_final;
  logic [DF_WORD_W-1:0] r_word;
  logic [OFFSET_W-1:0] r_value;
  logic [DF_ROW_W-1:0] r_next_row;

  assign r_ctx = ctx_q[r_id_q];
  assign r_live = r_valid_q && busy_q[r_id_q] && !done_q[r_id_q];
  assign r_desc = r_ctx.stream == STREAM_DESC;
  assign r_good = r_ok_q && !r_ctx.error;
  assign r_final = r_ctx.seen == r_ctx.beats - 1'b1;
  assign r_word = r_final ? r_ctx.last_word : DF_WORD_W'(DF_WORDS - 1);
  assign r_value = r_data_q[32*r_word+:32];
  assign r_next_row = (r_ctx.row == r_ctx.ring.hi) ? r_ctx.ring.lo : r_ctx.row + 1'b1;

  assign axi_ram_we = r_live && !r_desc;
  assign axi_ram_bank = r_ctx.stream != STREAM_IDX;
  assign axi_ram_row = r_ctx.row;
  assign axi_ram_wdata = r_data_q;

  assign axi_rings_desc_valid = r_live && r_desc;
  assign axi_rings_desc_tenant = r_ctx.tenant;
  assign axi_rings_desc_slot = r_ctx.slot;
  assign axi_rings_desc_error = !r_ok_q;
  assign axi_rings_desc_data = r_data_q;

  always_comb begin
    axi_pf_beat = '0;
    axi_pf_beat.tenant = r_ctx.tenant;
    axi_pf_beat.stream = r_ctx.stream;
    if (r_live && !r_desc && head_q[r_id_q] && !r_ctx.error) begin
      axi_pf_beat.valid = 1'b1;
      axi_pf_beat.count = DF_BEATS_W'(r_ok_q);
      axi_pf_beat.error = !r_ok_q;
      axi_pf_beat.frontier_valid = r_ok_q && r_ctx.stream == STREAM_OFF;
      axi_pf_beat.frontier = r_value;
    end
  end

  // IN-ORDER RETIRE
  // One finished head read leaves its stream per cycle, and the next read of the stream
  // becomes head, bringing the beats it already holds.
  logic [DF_IDS-1:0] pop_req;
  logic [DF_ID_W-1:0] pop_idx;
  logic pop_any;
  // verilator lint_off UNUSEDSIGNAL
  df_ctx_t pop_ctx;
  df_ctx_t next_ctx;
  // verilator lint_on UNUSEDSIGNAL
  logic next_beat;  // the new head has a beat in the R stage now
  logic next_beat_good;

  always_comb begin
    for (int i = 0; i < DF_IDS; i++) begin
      pop_req[i] = busy_q[i] && done_q[i] && head_q[i] && ctx_q[i].stream != STREAM_DESC;
    end
  end

  cnmp_prio_enc #(
      .N(DF_IDS)
  ) u_pop_enc (
      .in_req   (pop_req),
      .out_idx  (pop_idx),
      .out_valid(pop_any)
  );

  assign pop_ctx = ctx_q[pop_idx];
  assign next_ctx = ctx_q[pop_ctx.next];
  assign next_beat = r_live && pop_ctx.has_next && r_id_q == pop_ctx.next;
  assign next_beat_good = next_beat && r_good;

  always_comb begin
    axi_pf_pop = '0;
    axi_pf_pop.tenant = pop_ctx.tenant;
    axi_pf_pop.stream = pop_ctx.stream;
    if (pop_any) begin
      axi_pf_pop.valid  = 1'b1;
      axi_pf_pop.retire = 1'b1;
      if (pop_ctx.has_next) begin
        axi_pf_pop.count = next_ctx.good + DF_BEATS_W'(next_beat_good);
        axi_pf_pop.error = next_ctx.error || (next_beat && !r_ok_q);
        axi_pf_pop.frontier_valid = pop_ctx.stream == STREAM_OFF &&
            (next_beat_good || next_ctx.good != '0);
        axi_pf_pop.frontier = next_beat_good ? r_value : next_ctx.last_value;
      end
    end
  end

  // CONTEXT UPDATE
  logic desc_free;
  logic [TENANT_W-1:0] issue_tenant;
  logic [1:0] issue_stream;
  logic [1:0] pop_stream;

  assign desc_free = r_live && r_desc;
  assign issue_tenant = arb_idx;
  assign issue_stream = issue_req.stream;
  assign pop_stream = pop_ctx.stream;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_q <= '0;
      busy_q <= '0;
      done_q <= '0;
      head_q <= '0;
      tail_q <= '0;
      listed_q <= '0;
    end else begin
      // Beat
      if (r_live) begin
        ctx_q[r_id_q].row  <= r_next_row;
        ctx_q[r_id_q].seen <= r_ctx.seen + 1'b1;
        if (r_good) begin
          ctx_q[r_id_q].good <= r_ctx.good + 1'b1;
          ctx_q[r_id_q].last_value <= r_value;
        end else begin
          ctx_q[r_id_q].error <= 1'b1;
        end
        if (r_final) begin
          done_q[r_id_q] <= 1'b1;
        end
      end
      if (desc_free) begin
        busy_q[r_id_q] <= 1'b0;
      end

      // Retire
      if (pop_any) begin
        busy_q[pop_idx] <= 1'b0;
        head_q[pop_idx] <= 1'b0;
        if (pop_ctx.has_next) begin
          head_q[pop_ctx.next] <= 1'b1;
        end else begin
          listed_q[pop_ctx.tenant][pop_stream] <= 1'b0;
        end
      end

      // Issue
      if (issue) begin
        ctx_q[free_idx] <= '{
            tenant: issue_tenant,
            stream: issue_req.stream,
            slot: issue_req.slot,
            row: issue_req.row,
            ring: issue_req.ring,
            beats: issue_req.beats,
            seen: '0,
            good: '0,
            error: 1'b0,
            last_word: issue_req.last_word,
            last_value: '0,
            next: '0,
            has_next: 1'b0
        };
        busy_q[free_idx] <= 1'b1;
        done_q[free_idx] <= 1'b0;
        if (issue_req.stream != STREAM_DESC) begin
          logic tail_leaves;
          tail_leaves = pop_any && !pop_ctx.has_next && pop_ctx.tenant == issue_tenant &&
              pop_stream == issue_stream;
          tail_q[issue_tenant][issue_stream]   <= free_idx;
          listed_q[issue_tenant][issue_stream] <= 1'b1;
          if (listed_q[issue_tenant][issue_stream] && !tail_leaves) begin
            ctx_q[tail_q[issue_tenant][issue_stream]].next <= free_idx;
            ctx_q[tail_q[issue_tenant][issue_stream]].has_next <= 1'b1;
            head_q[free_idx] <= 1'b0;
          end else begin
            head_q[free_idx] <= 1'b1;
          end
        end else begin
          head_q[free_idx] <= 1'b0;
        end
      end
    end
  end

  // OUTSTANDING READS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
    end else begin
      for (int t = 0; t < NUM_TENANTS; t++) begin
        logic up;
        logic down_desc;
        logic down_pop;
        up = issue && int'(issue_tenant) == t;
        down_desc = desc_free && int'(r_ctx.tenant) == t;
        down_pop = pop_any && int'(pop_ctx.tenant) == t;
        if (up || down_desc || down_pop) begin
          outstanding_q[t] <= outstanding_q[t] + DF_OUT_W'(up) - DF_OUT_W'(down_desc) -
              DF_OUT_W'(down_pop);
        end
      end
    end
  end

  always_comb begin
    for (int t = 0; t < NUM_TENANTS; t++) begin
      axi_tenant_busy[t] = outstanding_q[t] != '0;
    end
  end

endmodule
