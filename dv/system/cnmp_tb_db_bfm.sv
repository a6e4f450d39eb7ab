module cnmp_tb_db_bfm
  import cnmp_pkg::*;
  import cnmp_tb_pkg::*;
(
    input logic clk,
    output logic [3:0] s_axi_db_awid,
    output logic [DB_ADDR_W-1:0] s_axi_db_awaddr,
    output logic [7:0] s_axi_db_awlen,
    output logic [2:0] s_axi_db_awsize,
    output logic [1:0] s_axi_db_awburst,
    output logic s_axi_db_awvalid,
    input logic s_axi_db_awready,
    output logic [DB_DATA_W-1:0] s_axi_db_wdata,
    output logic [DB_DATA_W/8-1:0] s_axi_db_wstrb,
    output logic s_axi_db_wlast,
    output logic s_axi_db_wvalid,
    input logic s_axi_db_wready,
    input logic [3:0] s_axi_db_bid,
    input logic [1:0] s_axi_db_bresp,
    input logic s_axi_db_bvalid,
    output logic s_axi_db_bready,
    output logic [3:0] s_axi_db_arid,
    output logic [DB_ADDR_W-1:0] s_axi_db_araddr,
    output logic [7:0] s_axi_db_arlen,
    output logic [2:0] s_axi_db_arsize,
    output logic [1:0] s_axi_db_arburst,
    output logic s_axi_db_arvalid,
    input logic s_axi_db_arready,
    input logic [3:0] s_axi_db_rid,
    input logic [DB_DATA_W-1:0] s_axi_db_rdata,
    input logic [1:0] s_axi_db_rresp,
    input logic s_axi_db_rlast,
    input logic s_axi_db_rvalid,
    output logic s_axi_db_rready
);

  localparam int WAIT_LIMIT = 1000;

  bit busy;
  logic [3:0] next_id;
  logic [1:0] last_resp;

  initial begin
    s_axi_db_awid = '0;
    s_axi_db_awaddr = '0;
    s_axi_db_awlen = '0;
    s_axi_db_awsize = 3'd2;
    s_axi_db_awburst = 2'b01;
    s_axi_db_awvalid = 1'b0;
    s_axi_db_wdata = '0;
    s_axi_db_wstrb = '0;
    s_axi_db_wlast = 1'b0;
    s_axi_db_wvalid = 1'b0;
    s_axi_db_bready = 1'b0;
    s_axi_db_arid = '0;
    s_axi_db_araddr = '0;
    s_axi_db_arlen = '0;
    s_axi_db_arsize = 3'd2;
    s_axi_db_arburst = 2'b01;
    s_axi_db_arvalid = 1'b0;
    s_axi_db_rready = 1'b0;
    next_id = '0;
  end

  task automatic claim();
    while (busy) @(posedge clk);
    busy = 1;
  endtask

  // One INCR beat of every strobe
  task automatic write(input logic [DB_ADDR_W-1:0] addr, input logic [DB_DATA_W-1:0] data);
    logic [DB_DATA_W-1:0] beats[$];
    beats.push_back(data);
    write_burst(addr, 2'b01, beats);
  endtask

  // A burst of every strobe set, the address offered with the first beat. W beats follow one a
  // cycle while ready is high, and the address and the last beat each drop once taken.
  task automatic write_burst(input logic [DB_ADDR_W-1:0] addr, input logic [1:0] burst,
                             input logic [DB_DATA_W-1:0] data[$]);
    bit aw_done = 0;
    int unsigned beat = 0;
    int unsigned waited = 0;
    logic [3:0] id;
    claim();
    id = next_id++;
    @(posedge clk);
    s_axi_db_awid <= id;
    s_axi_db_awaddr <= addr;
    s_axi_db_awlen <= 8'(data.size() - 1);
    s_axi_db_awburst <= burst;
    s_axi_db_awvalid <= 1'b1;
    s_axi_db_wdata <= data[0];
    s_axi_db_wstrb <= '1;
    s_axi_db_wlast <= data.size() == 1;
    s_axi_db_wvalid <= 1'b1;
    s_axi_db_bready <= 1'b1;
    while (!(aw_done && beat == data.size()) && waited < WAIT_LIMIT) begin
      @(posedge clk);
      waited++;
      if (s_axi_db_awvalid && s_axi_db_awready) begin
        aw_done = 1;
        s_axi_db_awvalid <= 1'b0;
      end
      if (s_axi_db_wvalid && s_axi_db_wready) begin
        beat++;
        if (beat == data.size()) s_axi_db_wvalid <= 1'b0;
        else begin
          s_axi_db_wdata <= data[beat];
          s_axi_db_wlast <= beat + 1 == data.size();
        end
      end
    end
    do begin
      @(posedge clk);
      waited++;
    end while (!s_axi_db_bvalid && waited < WAIT_LIMIT);
    if (waited >= WAIT_LIMIT)
      tb_fail($sformatf("doorbell burst %h: no handshake in %0d cycles", addr, WAIT_LIMIT));
    else begin
      last_resp = s_axi_db_bresp;
      if (s_axi_db_bid !== id) tb_fail($sformatf("doorbell bid %0d, expected %0d", s_axi_db_bid, id));
      if (s_axi_db_bresp !== 2'b00) tb_fail($sformatf("doorbell burst %h: bresp %0d", addr, s_axi_db_bresp));
    end
    s_axi_db_awvalid <= 1'b0;
    s_axi_db_awlen <= 8'd0;
    s_axi_db_awburst <= 2'b01;
    s_axi_db_wvalid <= 1'b0;
    s_axi_db_wlast <= 1'b0;
    s_axi_db_bready <= 1'b0;
    busy = 0;
  endtask

  task automatic read(input logic [DB_ADDR_W-1:0] addr, output logic [DB_DATA_W-1:0] data);
    int unsigned waited = 0;
    logic [3:0] id;
    claim();
    id = next_id++;
    data = 'x;
    @(posedge clk);
    s_axi_db_arid <= id;
    s_axi_db_araddr <= addr;
    s_axi_db_arlen <= 8'd0;
    s_axi_db_arvalid <= 1'b1;
    s_axi_db_rready <= 1'b1;
    do begin
      @(posedge clk);
      waited++;
    end while (!s_axi_db_arready && waited < WAIT_LIMIT);
    s_axi_db_arvalid <= 1'b0;
    while (!s_axi_db_rvalid && waited < WAIT_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= WAIT_LIMIT) tb_fail($sformatf("doorbell read %h: no handshake in %0d cycles", addr, WAIT_LIMIT));
    else begin
      data = s_axi_db_rdata;
      last_resp = s_axi_db_rresp;
      if (s_axi_db_rid !== id || s_axi_db_rlast !== 1'b1 || s_axi_db_rresp !== 2'b00)
        tb_fail($sformatf("doorbell read %h: rid %0d rlast %0d rresp %0d", addr, s_axi_db_rid,
                          s_axi_db_rlast, s_axi_db_rresp));
    end
    s_axi_db_rready <= 1'b0;
    busy = 0;
  endtask

endmodule
