// Merge output writer: result vectors and completion entries over AXI4 AW, W and B.
module cnmp_host_mg_writer
  import cnmp_pkg::*;
  import cnmp_host_mg_pkg::*;
#(
    localparam int BeatWidth = CHUNK_W + 1,
    localparam int CreditWidth = $clog2(MG_W_DEPTH + 1),
    localparam int OutWidth = $clog2(MG_B_DEPTH + 1),
    localparam int AwDepth = 4
) (
    input logic clk,
    input logic rst_n,

    // JOBS
    input  logic        slots_wr_job_valid,
    input  mg_job_t     slots_wr_job,
    output logic        wr_slots_job_take,
    input  logic        cpl_wr_valid,
    input  mg_cpl_req_t cpl_wr_req,
    output logic        wr_cpl_take,

    // SLOTS
    output logic                     wr_slots_free_valid,
    output logic     [  MSLOT_W-1:0] wr_slots_free_slot,
    output logic                     wr_in_rd_valid,
    output mg_addr_t                 wr_in_rd_addr,
    input  logic                     in_wr_rd_go,
    input  logic     [PAYLOAD_W-1:0] add_wr_rdata_s2,

    // AXI4 WRITE
    output logic [    AXI_ID_W-1:0] m_axi_awid,
    output logic [  AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic [             7:0] m_axi_awlen,
    output logic [             2:0] m_axi_awsize,
    output logic [             1:0] m_axi_awburst,
    output logic                    m_axi_awvalid,
    input  logic                    m_axi_awready,
    output logic [  AXI_DATA_W-1:0] m_axi_wdata,
    output logic [AXI_DATA_W/8-1:0] m_axi_wstrb,
    output logic                    m_axi_wlast,
    output logic                    m_axi_wvalid,
    input  logic                    m_axi_wready,
    // verilator lint_off UNUSEDSIGNAL
    // Every write uses ID 0, so responses return in issue order.
    input  logic [    AXI_ID_W-1:0] m_axi_bid,
    // verilator lint_on UNUSEDSIGNAL
    input  logic [             1:0] m_axi_bresp,
    input  logic                    m_axi_bvalid,
    output logic                    m_axi_bready,

    // RESULTS
    output logic                             wr_bag_valid,
    output mg_bag_result_t                   wr_bag,
    output logic                             wr_cpl_done_valid,
    output logic           [   TENANT_W-1:0] wr_cpl_done_tenant,
    output logic                             wr_cpl_done_error,
    output logic           [NUM_TENANTS-1:0] wr_tenant_busy
);

  typedef struct packed {
    logic [AXI_ADDR_W-1:0] addr;
    logic [7:0] len;
  } aw_entry_t;

  typedef struct packed {
    logic cpl;
    logic last;  // last burst of the job
    logic [TENANT_W-1:0] tenant;
    logic desc_slot;
    logic [MSLOT_W-1:0] slot;
    logic [15:0] bag;
  } b_entry_t;

  typedef struct packed {
    logic ram;  // beat read from the slot banks
    logic raw;  // completion entry, passed around the dividers
    logic last;
    logic [BAG_LEN_W-1:0] len;  // 0 gives +0.0
  } beat_t;

  // CURRENT JOB
  logic job_valid_q;
  logic job_cpl_q;
  logic job_empty_q;
  logic job_split_q;  // crosses a 4 KiB boundary, two bursts
  logic [MSLOT_W-1:0] job_slot_q;
  logic [TENANT_W-1:0] job_tenant_q;
  logic job_desc_slot_q;
  logic job_mean_q;
  logic [BAG_LEN_W-1:0] job_length_q;
  logic [15:0] job_bag_q;
  logic [AXI_ADDR_W-1:0] job_addr_q;
  logic [BeatWidth-1:0] job_beats_q;
  logic [BeatWidth-1:0] job_first_beats_q;
  logic [1:0] job_aw_left_q;
  logic [BeatWidth-1:0] job_beat_q;
  logic take_ok;
  logic finish;
  logic aw_push;
  logic issue;
  logic want;
  logic beat_ram;
  logic [CreditWidth-1:0] credit_q;
  logic cpl_inflight_q;
  logic [PAYLOAD_W-1:0] cpl_data_q;

  logic aw_in_ready;
  logic b_in_ready;
  // verilator lint_off UNUSEDSIGNAL
  // Buffer levels and the W push handshake are read by the bound checker.
  logic [$clog2(AwDepth+1)-1:0] aw_count;
  logic [OutWidth-1:0] b_count;
  logic [$clog2(MG_W_DEPTH+1)-1:0] w_count;
  logic w_in_ready;
  // verilator lint_on UNUSEDSIGNAL
  aw_entry_t aw_out;
  b_entry_t b_out;
  logic b_out_valid;

  // JOB INTAKE
  // A completion entry goes first, one at a time, because its data waits in cpl_data_q.
  assign finish = job_valid_q && (job_aw_left_q - 2'(aw_push)) == '0 &&
      (job_beat_q + BeatWidth'(issue)) == job_beats_q;
  assign take_ok = !job_valid_q || finish;
  assign wr_cpl_take = take_ok && cpl_wr_valid && !cpl_inflight_q;
  assign wr_slots_job_take = take_ok && slots_wr_job_valid && !wr_cpl_take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_valid_q <= 1'b0;
    end else if (take_ok) begin
      job_valid_q <= wr_cpl_take || wr_slots_job_take;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_aw_left_q <= '0;
      job_beat_q <= '0;
    end else if (wr_cpl_take || wr_slots_job_take) begin
      job_aw_left_q <= 2'd1;
      job_beat_q <= '0;
      if (wr_slots_job_take) begin
        job_aw_left_q <= (7'(slots_wr_job.info.last_chunk) + 7'd1 >
                          7'd64 - 7'(slots_wr_job.info.out_line[5:0])) ? 2'd2 : 2'd1;
      end
    end else begin
      job_aw_left_q <= job_aw_left_q - 2'(aw_push);
      job_beat_q <= job_beat_q + BeatWidth'(issue);
    end
  end

  always_ff @(posedge clk) begin
    if (wr_cpl_take) begin
      job_cpl_q <= 1'b1;
      job_empty_q <= 1'b0;
      job_split_q <= 1'b0;
      job_slot_q <= '0;
      job_tenant_q <= cpl_wr_req.tenant;
      job_desc_slot_q <= 1'b0;
      job_mean_q <= 1'b0;
      job_length_q <= '0;
      job_bag_q <= '0;
      job_addr_q <= cpl_wr_req.addr;
      job_beats_q <= BeatWidth'(1);
      job_first_beats_q <= BeatWidth'(1);
      cpl_data_q <= cpl_wr_req.entry;
    end else if (wr_slots_job_take) begin
      logic [6:0] to_boundary;
      logic [BeatWidth-1:0] beats;
      to_boundary = 7'd64 - 7'(slots_wr_job.info.out_line[5:0]);
      beats = BeatWidth'(slots_wr_job.info.last_chunk) + 1'b1;
      job_cpl_q <= 1'b0;
      job_empty_q <= slots_wr_job.empty;
      job_split_q <= 7'(beats) > to_boundary;
      job_slot_q <= slots_wr_job.slot;
      job_tenant_q <= slots_wr_job.info.tenant;
      job_desc_slot_q <= slots_wr_job.info.desc_slot;
      job_mean_q <= slots_wr_job.info.op == OP_MEAN;
      job_length_q <= slots_wr_job.info.length;
      job_bag_q <= slots_wr_job.info.bag;
      job_addr_q <= {slots_wr_job.info.out_line, 6'b0};
      job_beats_q <= beats;
      job_first_beats_q <= (7'(beats) > to_boundary) ? BeatWidth'(to_boundary) : beats;
    end
  end

  // WRITE ADDRESSES
  logic aw_first;
  aw_entry_t aw_in;
  b_entry_t b_in;

  assign aw_first = job_aw_left_q == (job_split_q ? 2'd2 : 2'd1);
  assign aw_push = job_valid_q && job_aw_left_q != '0 && aw_in_ready && b_in_ready;
  assign aw_in = '{
          addr: aw_first ? job_addr_q : {job_addr_q[AXI_ADDR_W-1:12] + 1'b1, 12'h000},
          len:
          aw_first
          ?
          8'(job_first_beats_q - 1'b1)
          : 8'(
          job_beats_q
          ) - 8'(
          job_first_beats_q
          ) - 8'd1
      };
  assign b_in = '{
          cpl: job_cpl_q,
          last: job_aw_left_q == 2'd1,
          tenant: job_tenant_q,
          desc_slot: job_desc_slot_q,
          slot: job_slot_q,
          bag: job_bag_q
      };

  cnmp_fifo_flop #(
      .WIDTH($bits(aw_entry_t)),
      .DEPTH(AwDepth)
  ) u_aw_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (aw_push),
      .in_ready (aw_in_ready),
      .in_data  (aw_in),
      .out_valid(m_axi_awvalid),
      .out_ready(m_axi_awready),
      .out_data (aw_out),
      .out_count(aw_count)
  );

  assign m_axi_awid = '0;
  assign m_axi_awaddr = aw_out.addr;
  assign m_axi_awlen = aw_out.len;
  assign m_axi_awsize = AXI_SIZE_64B;
  assign m_axi_awburst = AXI_BURST_INCR;

  cnmp_fifo_flop #(
      .WIDTH($bits(b_entry_t)),
      .DEPTH(MG_B_DEPTH)
  ) u_b_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (aw_push),
      .in_ready (b_in_ready),
      .in_data  (b_in),
      .out_valid(b_out_valid),
      .out_ready(m_axi_bvalid),
      .out_data (b_out),
      .out_count(b_count)
  );

  assign m_axi_bready = b_out_valid;

  // BEAT ISSUE
  // A beat is issued only with room for it in the W buffer, so the divider pipeline never stalls.
  beat_t beat;

  assign beat_ram = !job_cpl_q && !job_empty_q;
  assign want = job_valid_q && job_beat_q != job_beats_q && credit_q != '0;
  assign wr_in_rd_valid = want && beat_ram;
  assign wr_in_rd_addr = '{slot: job_slot_q, chunk: job_beat_q[CHUNK_W-1:0]};
  assign issue = want && (!beat_ram || in_wr_rd_go);
  assign beat = '{
          ram: beat_ram,
          raw: job_cpl_q,
          last:
          job_beat_q
          ==
          job_beats_q
          - 1'b1 || (
          job_split_q && job_beat_q == job_first_beats_q - 1'b1
          ),
          len: (job_cpl_q || job_empty_q) ? '0 : job_mean_q ? job_length_q : BAG_LEN_W'(1)
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_slots_free_valid <= 1'b0;
      wr_slots_free_slot  <= '0;
    end else begin
      wr_slots_free_valid <= issue && !job_cpl_q && job_beat_q == job_beats_q - 1'b1;
      if (issue) begin
        wr_slots_free_slot <= job_slot_q;
      end
    end
  end

  // DATA PIPELINE
  localparam int OutStage = 3 + MG_DIV_LATENCY;

  logic [OutStage:1] beat_valid_q;
  beat_t [3:1] beat_q;
  logic [OutStage:4] beat_last_q;
  logic [OutStage:4] beat_raw_q;
  logic [PAYLOAD_W-1:0] data_s3;
  logic [PAYLOAD_W-1:0] mean_out;
  // verilator lint_off UNUSEDSIGNAL
  // The divider valid bits run beside beat_valid_q and are compared with it by the checker.
  logic [CHUNK_FP32-1:0] mean_valid;
  // verilator lint_on UNUSEDSIGNAL
  logic w_push;
  logic w_out_valid;
  logic [PAYLOAD_W:0] w_out;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_q <= '0;
    end else begin
      beat_valid_q <= {beat_valid_q[OutStage-1:1], issue};
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      beat_q[1] <= beat;
    end
    if (beat_valid_q[1]) begin
      beat_q[2] <= beat_q[1];
    end
    if (beat_valid_q[2]) begin
      beat_q[3] <= beat_q[2];
      data_s3   <= beat_q[2].ram ? add_wr_rdata_s2 : '0;
    end
    beat_last_q <= {beat_last_q[OutStage-1:4], beat_q[3].last};
    beat_raw_q  <= {beat_raw_q[OutStage-1:4], beat_q[3].raw};
  end

  // MEAN divides by the bag length, SUM and WSUM by one, which is exact, and an empty bag by
  // zero, which gives +0.0.
  for (genvar e = 0; e < CHUNK_FP32; e++) begin : g_mean
    cnmp_fp32_div_len u_div (
        .clk      (clk),
        .rst_n    (rst_n),
        .en       (1'b1),
        .in_valid (beat_valid_q[3]),
        .in_sum   (data_s3[FP32_W*e+:FP32_W]),
        .in_len   (beat_q[3].len),
        .out_valid(mean_valid[e]),
        .out_mean (mean_out[FP32_W*e+:FP32_W])
    );
  end

  // W BUFFER
  assign w_push = beat_valid_q[OutStage];

  cnmp_fifo_flop #(
      .WIDTH(PAYLOAD_W + 1),
      .DEPTH(MG_W_DEPTH)
  ) u_w_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (w_push),
      .in_ready (w_in_ready),
      .in_data  ({beat_last_q[OutStage], beat_raw_q[OutStage] ? cpl_data_q : mean_out}),
      .out_valid(w_out_valid),
      .out_ready(m_axi_wready),
      .out_data (w_out),
      .out_count(w_count)
  );

  assign m_axi_wvalid = w_out_valid;
  assign m_axi_wdata  = w_out[PAYLOAD_W-1:0];
  assign m_axi_wlast  = w_out[PAYLOAD_W];
  assign m_axi_wstrb  = '1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_q <= CreditWidth'(MG_W_DEPTH);
      cpl_inflight_q <= 1'b0;
    end else begin
      credit_q <= credit_q - CreditWidth'(issue) + CreditWidth'(m_axi_wvalid && m_axi_wready);
      if (wr_cpl_take) begin
        cpl_inflight_q <= 1'b1;
      end else if (w_push && beat_raw_q[OutStage]) begin
        cpl_inflight_q <= 1'b0;
      end
    end
  end

  // WRITE RESPONSES
  // A vector split in two bursts is written only if both responses are OKAY.
  logic b_take;
  logic b_error;
  logic burst_error_q;

  assign b_take  = m_axi_bvalid && m_axi_bready;
  assign b_error = m_axi_bresp != AXI_RESP_OKAY;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_error_q <= 1'b0;
      wr_bag_valid <= 1'b0;
      wr_bag <= '0;
      wr_cpl_done_valid <= 1'b0;
      wr_cpl_done_tenant <= '0;
      wr_cpl_done_error <= 1'b0;
    end else begin
      wr_bag_valid <= b_take && !b_out.cpl && b_out.last;
      wr_cpl_done_valid <= b_take && b_out.cpl;
      if (b_take && !b_out.cpl) begin
        burst_error_q <= b_out.last ? 1'b0 : burst_error_q || b_error;
        wr_bag <= '{
            tenant: b_out.tenant,
            desc_slot: b_out.desc_slot,
            written: !(burst_error_q || b_error),
            cause: (burst_error_q || b_error) ? CAUSE_AXI_WR : CAUSE_NONE,
            dest_valid: 1'b0,
            dest: '0,
            slot: b_out.slot,
            bag: b_out.bag
        };
      end
      if (b_take && b_out.cpl) begin
        wr_cpl_done_tenant <= b_out.tenant;
        wr_cpl_done_error  <= b_error;
      end
    end
  end

  // TENANT TRAFFIC
  logic [NUM_TENANTS-1:0][OutWidth-1:0] outstanding_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
    end else begin
      for (int t = 0; t < NUM_TENANTS; t++) begin
        logic up;
        logic down;
        up   = aw_push && int'(job_tenant_q) == t;
        down = b_take && int'(b_out.tenant) == t;
        if (up && !down) begin
          outstanding_q[t] <= outstanding_q[t] + 1'b1;
        end else if (down && !up) begin
          outstanding_q[t] <= outstanding_q[t] - 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int t = 0; t < NUM_TENANTS; t++) begin
      wr_tenant_busy[t] = outstanding_q[t] != '0 || (job_valid_q && int'(job_tenant_q) == t);
    end
  end

endmodule
