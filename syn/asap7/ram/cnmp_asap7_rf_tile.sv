// One ASAP7 1R1W register-file macro, chosen by its depth and width.
module cnmp_asap7_rf_tile #(
    parameter  int TILE_DEPTH,
    parameter  int TILE_WIDTH,
    localparam int AddrWidth  = $clog2(TILE_DEPTH)
) (
    input  logic                  clk,
    input  logic                  in_re,
    input  logic [ AddrWidth-1:0] in_raddr,
    output logic [TILE_WIDTH-1:0] out_rdata,
    input  logic                  in_we,
    input  logic [ AddrWidth-1:0] in_waddr,
    input  logic [TILE_WIDTH-1:0] in_wdata
);

  if (TILE_DEPTH == 128 && TILE_WIDTH == 64) begin : g_128x64
    fakeregfile_128x64 u_macro (
        .rclk     (clk),
        .wclk     (clk),
        .ren_in   (in_re),
        .raddr_in (in_raddr),
        .rdata_out(out_rdata),
        .wen_in   (in_we),
        .waddr_in (in_waddr),
        .wdata_in (in_wdata),
        .wmask_in ('1)
    );
  end else if (TILE_DEPTH == 64 && TILE_WIDTH == 64) begin : g_64x64
    fakeregfile_64x64 u_macro (
        .rclk     (clk),
        .wclk     (clk),
        .ren_in   (in_re),
        .raddr_in (in_raddr),
        .rdata_out(out_rdata),
        .wen_in   (in_we),
        .waddr_in (in_waddr),
        .wdata_in (in_wdata),
        .wmask_in ('1)
    );
  end else if (TILE_DEPTH == 32 && TILE_WIDTH == 46) begin : g_32x46
    fakeregfile_32x46 u_macro (
        .rclk     (clk),
        .wclk     (clk),
        .ren_in   (in_re),
        .raddr_in (in_raddr),
        .rdata_out(out_rdata),
        .wen_in   (in_we),
        .waddr_in (in_waddr),
        .wdata_in (in_wdata),
        .wmask_in ('1)
    );
  end else begin : g_unsupported
    $error("no ASAP7 register-file macro of %0d x %0d", TILE_DEPTH, TILE_WIDTH);
  end

endmodule
