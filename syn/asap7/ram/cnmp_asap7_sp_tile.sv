// One ASAP7 single-port SRAM macro, chosen by its depth and width.
module cnmp_asap7_sp_tile #(
    parameter  int TILE_DEPTH,
    parameter  int TILE_WIDTH,
    localparam int AddrWidth  = $clog2(TILE_DEPTH)
) (
    input  logic                  clk,
    input  logic                  in_ce,
    input  logic                  in_we,
    input  logic [ AddrWidth-1:0] in_addr,
    input  logic [TILE_WIDTH-1:0] in_wdata,
    output logic [TILE_WIDTH-1:0] out_rdata
);

  if (TILE_DEPTH == 256 && TILE_WIDTH == 256) begin : g_256x256
    fakeram7_256x256 u_macro (
        .clk    (clk),
        .ce_in  (in_ce),
        .we_in  (in_we),
        .addr_in(in_addr),
        .wd_in  (in_wdata),
        .rd_out (out_rdata)
    );
  end else if (TILE_DEPTH == 64 && TILE_WIDTH == 256) begin : g_64x256
    fakeram7_64x256 u_macro (
        .clk    (clk),
        .ce_in  (in_ce),
        .we_in  (in_we),
        .addr_in(in_addr),
        .wd_in  (in_wdata),
        .rd_out (out_rdata)
    );
  end else if (TILE_DEPTH == 256 && TILE_WIDTH == 128) begin : g_256x128
    fakeram_256x128 u_macro (
        .clk    (clk),
        .ce_in  (in_ce),
        .we_in  (in_we),
        .addr_in(in_addr),
        .wd_in  (in_wdata),
        .rd_out (out_rdata)
    );
  end else if (TILE_DEPTH == 256 && TILE_WIDTH == 64) begin : g_256x64
    fakeram_256x64 u_macro (
        .clk    (clk),
        .ce_in  (in_ce),
        .we_in  (in_we),
        .addr_in(in_addr),
        .wd_in  (in_wdata),
        .rd_out (out_rdata)
    );
  end else if (TILE_DEPTH == 256 && TILE_WIDTH == 32) begin : g_256x32
    fakeram7_256x32 u_macro (
        .clk    (clk),
        .ce_in  (in_ce),
        .we_in  (in_we),
        .addr_in(in_addr),
        .wd_in  (in_wdata),
        .rd_out (out_rdata)
    );
  end else if (TILE_DEPTH == 2048 && TILE_WIDTH == 39) begin : g_2048x39
    fakeram7_2048x39 u_macro (
        .clk    (clk),
        .ce_in  (in_ce),
        .we_in  (in_we),
        .addr_in(in_addr),
        .wd_in  (in_wdata),
        .rd_out (out_rdata)
    );
  end else if (TILE_DEPTH == 128 && TILE_WIDTH == 64) begin : g_128x64
    fakeram7_128x64 u_macro (
        .clk    (clk),
        .ce_in  (in_ce),
        .we_in  (in_we),
        .addr_in(in_addr),
        .wd_in  (in_wdata),
        .rd_out (out_rdata)
    );
  end else begin : g_unsupported
    $error("no ASAP7 single-port macro of %0d x %0d", TILE_DEPTH, TILE_WIDTH);
  end

endmodule
