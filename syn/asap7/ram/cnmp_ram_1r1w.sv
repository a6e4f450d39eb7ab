// Two-port RAM for ASAP7, in flops up to 4,096 bits and in register-file macros above.
module cnmp_ram_1r1w #(
    parameter  int WIDTH,
    parameter  int DEPTH,
    localparam int AddrWidth = $clog2(DEPTH)
) (
    input  logic                 clk,
    input  logic                 in_re,
    input  logic [AddrWidth-1:0] in_raddr,
    output logic [    WIDTH-1:0] out_rdata,
    input  logic                 in_we,
    input  logic [AddrWidth-1:0] in_waddr,
    input  logic [    WIDTH-1:0] in_wdata
);

  localparam int FlopBits = 4096;

  // MACRO CHOICE
  // The macro with the fewest tiles wins, then the one with the fewest unused bits.
  localparam int Macros = 3;
  localparam int MacroDepth[Macros] = '{128, 64, 32};
  localparam int MacroWidth[Macros] = '{64, 64, 46};

  function automatic int tiles(int depth, int width);
    return ((DEPTH + depth - 1) / depth) * ((WIDTH + width - 1) / width);
  endfunction

  function automatic int best_macro();
    int best = 0;
    for (int m = 1; m < Macros; m++) begin
      int count = tiles(MacroDepth[m], MacroWidth[m]);
      int best_count = tiles(MacroDepth[best], MacroWidth[best]);
      if (count < best_count || (count == best_count
          && count * MacroDepth[m] * MacroWidth[m]
          < best_count * MacroDepth[best] * MacroWidth[best])) begin
        best = m;
      end
    end
    return best;
  endfunction

  if (WIDTH * DEPTH <= FlopBits) begin : g_flops
    logic [WIDTH-1:0] mem_q[DEPTH];

    always_ff @(posedge clk) begin
      if (in_we) begin
        mem_q[in_waddr] <= in_wdata;
      end
      if (in_re) begin
        out_rdata <= mem_q[in_raddr];
      end
    end
  end else begin : g_macros
    localparam int Choice = best_macro();
    localparam int TileDepth = MacroDepth[Choice];
    localparam int TileWidth = MacroWidth[Choice];
    localparam int TileAddrWidth = $clog2(TileDepth);
    localparam int Rows = (DEPTH + TileDepth - 1) / TileDepth;
    localparam int Columns = (WIDTH + TileWidth - 1) / TileWidth;
    localparam int RowWidth = (Rows > 1) ? $clog2(Rows) : 1;

    logic [Columns*TileWidth-1:0] wdata_padded;
    logic [TileAddrWidth-1:0] tile_raddr;
    logic [TileAddrWidth-1:0] tile_waddr;
    logic [RowWidth-1:0] read_row;
    logic [RowWidth-1:0] write_row;
    logic [Rows-1:0][Columns*TileWidth-1:0] row_rdata;
    logic read_q;  // macro outputs carry the word read last cycle
    logic [RowWidth-1:0] read_row_q;
    logic [WIDTH-1:0] macro_rdata;
    logic [WIDTH-1:0] hold_q;

    // ADDRESS SPLIT
    assign wdata_padded = (Columns * TileWidth)'(in_wdata);
    assign tile_raddr   = TileAddrWidth'(in_raddr);
    assign tile_waddr   = TileAddrWidth'(in_waddr);
    if (Rows > 1) begin : g_row
      assign read_row  = RowWidth'(in_raddr >> TileAddrWidth);
      assign write_row = RowWidth'(in_waddr >> TileAddrWidth);
    end else begin : g_single_row
      assign read_row  = '0;
      assign write_row = '0;
    end

    // TILES
    for (genvar r = 0; r < Rows; r++) begin : g_rows
      for (genvar c = 0; c < Columns; c++) begin : g_columns
        cnmp_asap7_rf_tile #(
            .TILE_DEPTH(TileDepth),
            .TILE_WIDTH(TileWidth)
        ) u_tile (
            .clk      (clk),
            .in_re    (in_re && (read_row == RowWidth'(r))),
            .in_raddr (tile_raddr),
            .out_rdata(row_rdata[r][c*TileWidth+:TileWidth]),
            .in_we    (in_we && (write_row == RowWidth'(r))),
            .in_waddr (tile_waddr),
            .in_wdata (wdata_padded[c*TileWidth+:TileWidth])
        );
      end
    end

    // READ DATA
    // The macros do not hold their output after a cycle without a read, so the wrapper
    // keeps the last word in hold_q.
    always_ff @(posedge clk) begin
      read_q <= in_re;
    end

    always_ff @(posedge clk) begin
      if (in_re) begin
        read_row_q <= read_row;
      end
    end

    assign macro_rdata = WIDTH'(row_rdata[read_row_q]);

    always_ff @(posedge clk) begin
      if (read_q) begin
        hold_q <= macro_rdata;
      end
    end

    assign out_rdata = read_q ? macro_rdata : hold_q;
  end

endmodule
