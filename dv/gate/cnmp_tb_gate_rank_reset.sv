// Rank netlist leaving reset from X, with every control output checked for X and Z.
`timescale 1ns / 1ps
module cnmp_tb_gate_rank_reset;

  // Icarus cannot read cnmp_pkg, so the packed port types are given by their widths. A width
  // that no longer matches the netlist shows as a port warning, which fails the build.
  localparam int PktHdrWidth = 128;
  localparam int PktRdReqWidth = 11;
  localparam int RspHdrWidth = 128;
  localparam int PayloadWidth = 512;
  localparam int Subchannels = 2;
  localparam int DramCmdWidth = 29;
  localparam int DramDataWidth = 320;

  localparam int ResetCycles = 16;
  localparam int RunCycles = 200;

  logic clk;
  logic rst_n;

  logic ctl_rank_pkt_wr_valid;
  logic [PktHdrWidth-1:0] ctl_rank_pkt_wr_hdr;
  logic [PayloadWidth-1:0] ctl_rank_pkt_wr_payload;
  logic ctl_rank_pkt_rd_valid;
  logic [PktRdReqWidth-1:0] ctl_rank_pkt_rd_req;
  wire rank_ctl_pkt_rsp_valid;
  wire [RspHdrWidth-1:0] rank_ctl_pkt_rsp_hdr;
  wire [PayloadWidth-1:0] rank_ctl_pkt_rsp_payload;
  logic ctl_rank_win_grant;
  logic ctl_rank_win_close;
  wire rank_ctl_win_released;
  wire [Subchannels-1:0] rank_dram_cmd_valid;
  wire [Subchannels*DramCmdWidth-1:0] rank_dram_cmd;
  logic [Subchannels-1:0] dram_rank_rd_valid;
  logic [Subchannels*DramDataWidth-1:0] dram_rank_rd_data;

  int unsigned cycle;
  int unsigned errors;

  cnmp_rank_top u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .ctl_rank_pkt_wr_valid(ctl_rank_pkt_wr_valid),
      .ctl_rank_pkt_wr_hdr(ctl_rank_pkt_wr_hdr),
      .ctl_rank_pkt_wr_payload(ctl_rank_pkt_wr_payload),
      .ctl_rank_pkt_rd_valid(ctl_rank_pkt_rd_valid),
      .ctl_rank_pkt_rd_req(ctl_rank_pkt_rd_req),
      .rank_ctl_pkt_rsp_valid(rank_ctl_pkt_rsp_valid),
      .rank_ctl_pkt_rsp_hdr(rank_ctl_pkt_rsp_hdr),
      .rank_ctl_pkt_rsp_payload(rank_ctl_pkt_rsp_payload),
      .ctl_rank_win_grant(ctl_rank_win_grant),
      .ctl_rank_win_close(ctl_rank_win_close),
      .rank_ctl_win_released(rank_ctl_win_released),
      .rank_dram_cmd_valid(rank_dram_cmd_valid),
      .rank_dram_cmd(rank_dram_cmd),
      .dram_rank_rd_valid(dram_rank_rd_valid),
      .dram_rank_rd_data(dram_rank_rd_data)
  );

  // CHECKS
  task automatic check_known(input string name, input logic [1023:0] value, input int width);
    for (int i = 0; i < width; i++) begin
      if (value[i] !== 1'b0 && value[i] !== 1'b1) begin
        errors++;
        if (errors <= 20) $display("ERROR cycle %0d: %s[%0d] is %b", cycle, name, i, value[i]);
      end
    end
  endtask

  task automatic check_value(input string name, input logic [1023:0] value,
                             input logic [1023:0] expected, input int width);
    for (int i = 0; i < width; i++) begin
      if (value[i] !== expected[i]) begin
        errors++;
        if (errors <= 20)
          $display("ERROR cycle %0d: %s[%0d] is %b, not %b", cycle, name, i, value[i], expected[i]);
      end
    end
  endtask

  // Outputs are sampled on the falling edge, half a cycle after the flops that drive them.
  always @(negedge clk) begin
    if (rst_n) begin
      check_known("rank_ctl_pkt_rsp_valid", rank_ctl_pkt_rsp_valid, 1);
      check_known("rank_ctl_win_released", rank_ctl_win_released, 1);
      check_known("rank_dram_cmd_valid", rank_dram_cmd_valid, Subchannels);
      check_known("rank_dram_cmd", rank_dram_cmd, Subchannels * DramCmdWidth);
    end
  end

  // No read and no grant is given, so the rank holds no window, issues nothing and answers
  // nothing, from reset on.
  always @(negedge clk) begin
    if (rst_n) begin
      check_value("rank_ctl_pkt_rsp_valid", rank_ctl_pkt_rsp_valid, 1'b0, 1);
      check_value("rank_ctl_win_released", rank_ctl_win_released, 1'b1, 1);
      check_value("rank_dram_cmd_valid", rank_dram_cmd_valid, '0, Subchannels);
    end
  end

  // CLOCK AND RESET
  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    cycle = 0;
    errors = 0;
    rst_n = 1'b0;
    ctl_rank_pkt_wr_valid = 1'b0;
    ctl_rank_pkt_wr_hdr = '0;
    ctl_rank_pkt_wr_payload = '0;
    ctl_rank_pkt_rd_valid = 1'b0;
    ctl_rank_pkt_rd_req = '0;
    ctl_rank_win_grant = 1'b0;
    ctl_rank_win_close = 1'b0;
    dram_rank_rd_valid = '0;
    dram_rank_rd_data = '0;

    repeat (ResetCycles) @(posedge clk);
    #0.5 rst_n = 1'b1;
    repeat (RunCycles) @(posedge clk);

    if (errors == 0)
      $display("TEST PASSED %0d cycles after reset, every control output known", RunCycles);
    else $display("TEST FAILED %0d unknown control output bits", errors);
    $finish;
  end

endmodule
