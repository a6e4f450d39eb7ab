// Doorbell slave: one 4 KiB page per tenant, with the submission ring tail at offset 0.
module cnmp_host_regs_db
  import cnmp_pkg::*;
#(
    localparam int IdWidth = 4
) (
    input logic clk,
    input logic rst_n,

    // WRITE
    input  logic [  IdWidth-1:0] s_axi_db_awid,
    input  logic [DB_ADDR_W-1:0] s_axi_db_awaddr,
    input  logic [          7:0] s_axi_db_awlen,
    input  logic [          2:0] s_axi_db_awsize,
    input  logic [          1:0] s_axi_db_awburst,
    input  logic                 s_axi_db_awvalid,
    output logic                 s_axi_db_awready,

    input  logic [  DB_DATA_W-1:0] s_axi_db_wdata,
    input  logic [DB_DATA_W/8-1:0] s_axi_db_wstrb,
    // verilator lint_off UNUSEDSIGNAL
    // A burst ends on its counted last beat.
    input  logic                   s_axi_db_wlast,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                   s_axi_db_wvalid,
    output logic                   s_axi_db_wready,

    output logic [IdWidth-1:0] s_axi_db_bid,
    output logic [        1:0] s_axi_db_bresp,
    output logic               s_axi_db_bvalid,
    input  logic               s_axi_db_bready,

    // READ
    input  logic [  IdWidth-1:0] s_axi_db_arid,
    input  logic [DB_ADDR_W-1:0] s_axi_db_araddr,
    input  logic [          7:0] s_axi_db_arlen,
    input  logic [          2:0] s_axi_db_arsize,
    input  logic [          1:0] s_axi_db_arburst,
    input  logic                 s_axi_db_arvalid,
    output logic                 s_axi_db_arready,

    output logic [  IdWidth-1:0] s_axi_db_rid,
    output logic [DB_DATA_W-1:0] s_axi_db_rdata,
    output logic [          1:0] s_axi_db_rresp,
    output logic                 s_axi_db_rlast,
    output logic                 s_axi_db_rvalid,
    input  logic                 s_axi_db_rready,

    // TAILS
    output logic [NUM_TENANTS-1:0][31:0] db_regs_sq_tail
);

  localparam logic [1:0] BurstFixed = 2'b00;
  localparam logic [1:0] BurstWrap = 2'b10;
  localparam logic [1:0] RespOkay = 2'b00;
  localparam int PageBits = 12;

  typedef struct packed {
    logic [IdWidth-1:0] id;
    logic [DB_ADDR_W-1:0] addr;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
  } db_burst_t;

  db_burst_t wr_q;
  logic wr_active_q;  // address taken, data beats expected
  logic wr_resp_q;  // B pending
  logic [7:0] wr_beat_q;
  db_burst_t rd_q;
  logic rd_active_q;
  logic [7:0] rd_beat_q;
  logic [NUM_TENANTS-1:0][31:0] tail_q;

  logic aw_take;
  logic w_take;
  logic ar_take;
  logic r_take;
  logic [DB_ADDR_W-1:0] wr_next_addr;
  logic [DB_ADDR_W-1:0] rd_next_addr;
  logic [TENANT_W-1:0] wr_tenant;
  logic [TENANT_W-1:0] rd_tenant;
  logic wr_is_tail;
  logic rd_is_tail;

  // Next beat address of a burst, wrapping bursts fold inside their aligned window.
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [DB_ADDR_W-1:0] next_addr(input db_burst_t burst);
    // verilator lint_on UNUSEDSIGNAL
    logic [DB_ADDR_W-1:0] step;
    logic [DB_ADDR_W-1:0] incr;
    logic [DB_ADDR_W-1:0] wrap_mask;
    step = DB_ADDR_W'(1) << burst.size;
    incr = (burst.addr & ~(step - 1'b1)) + step;
    wrap_mask = (DB_ADDR_W'({1'b0, burst.len}) + 1'b1) << burst.size;
    wrap_mask = wrap_mask - 1'b1;
    case (burst.burst)
      BurstFixed: next_addr = burst.addr;
      BurstWrap: next_addr = (burst.addr & ~wrap_mask) | (incr & wrap_mask);
      default: next_addr = incr;
    endcase
  endfunction

  // WRITE BURSTS
  assign s_axi_db_awready = !wr_active_q && !wr_resp_q;
  assign aw_take = s_axi_db_awvalid && s_axi_db_awready;
  assign s_axi_db_wready = wr_active_q;
  assign w_take = s_axi_db_wvalid && s_axi_db_wready;
  assign wr_next_addr = next_addr(wr_q);
  assign wr_tenant = wr_q.addr[PageBits+:TENANT_W];
  assign wr_is_tail = wr_q.addr[PageBits-1:2] == '0;

  assign s_axi_db_bvalid = wr_resp_q;
  assign s_axi_db_bid = wr_q.id;
  assign s_axi_db_bresp = RespOkay;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_q <= '0;
      wr_active_q <= 1'b0;
      wr_resp_q <= 1'b0;
      wr_beat_q <= '0;
    end else begin
      if (aw_take) begin
        wr_q.id <= s_axi_db_awid;
        wr_q.addr <= s_axi_db_awaddr;
        wr_q.len <= s_axi_db_awlen;
        wr_q.size <= (s_axi_db_awsize > 3'd2) ? 3'd2 : s_axi_db_awsize;
        wr_q.burst <= s_axi_db_awburst;
        wr_active_q <= 1'b1;
        wr_beat_q <= '0;
      end else if (w_take) begin
        wr_q.addr <= wr_next_addr;
        wr_beat_q <= wr_beat_q + 1'b1;
        // The burst ends on its counted last beat, whatever wlast says.
        if (wr_beat_q == wr_q.len) begin
          wr_active_q <= 1'b0;
          wr_resp_q   <= 1'b1;
        end
      end
      if (s_axi_db_bvalid && s_axi_db_bready) begin
        wr_resp_q <= 1'b0;
      end
    end
  end

  // TAILS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_q <= '0;
    end else if (w_take && wr_is_tail) begin
      for (int b = 0; b < DB_DATA_W / 8; b++) begin
        if (s_axi_db_wstrb[b]) begin
          tail_q[wr_tenant][8*b+:8] <= s_axi_db_wdata[8*b+:8];
        end
      end
    end
  end

  assign db_regs_sq_tail = tail_q;

  // READ BURSTS
  assign s_axi_db_arready = !rd_active_q;
  assign ar_take = s_axi_db_arvalid && s_axi_db_arready;
  assign r_take = s_axi_db_rvalid && s_axi_db_rready;
  assign rd_next_addr = next_addr(rd_q);
  assign rd_tenant = rd_q.addr[PageBits+:TENANT_W];
  assign rd_is_tail = rd_q.addr[PageBits-1:2] == '0;

  assign s_axi_db_rvalid = rd_active_q;
  assign s_axi_db_rid = rd_q.id;
  assign s_axi_db_rdata = rd_is_tail ? tail_q[rd_tenant] : '0;
  assign s_axi_db_rresp = RespOkay;
  assign s_axi_db_rlast = rd_beat_q == rd_q.len;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_q <= '0;
      rd_active_q <= 1'b0;
      rd_beat_q <= '0;
    end else begin
      if (ar_take) begin
        rd_q.id <= s_axi_db_arid;
        rd_q.addr <= s_axi_db_araddr;
        rd_q.len <= s_axi_db_arlen;
        rd_q.size <= (s_axi_db_arsize > 3'd2) ? 3'd2 : s_axi_db_arsize;
        rd_q.burst <= s_axi_db_arburst;
        rd_active_q <= 1'b1;
        rd_beat_q <= '0;
      end else if (r_take) begin
        rd_q.addr <= rd_next_addr;
        rd_beat_q <= rd_beat_q + 1'b1;
        if (s_axi_db_rlast) begin
          rd_active_q <= 1'b0;
        end
      end
    end
  end

endmodule
