// Single-port RAM for ASAP7, in flops up to 4,096 bits and in SRAM macros above.
module cnmp_ram_1rw #(
    parameter  int WIDTH,
    parameter  int DEPTH,
    localparam int AddrWidth = $clog2(DEPTH)
) (
    input  logic                 clk,
    input  logic                 in_en,
    input  logic                 in_we,
    input  logic [AddrWidth-1:0] in_addr,
    input  logic [    WIDTH-1:0] in_wdata,
    output logic [    WIDTH-1:0] out_rdata
);

  localparam int FlopBits = 4096;

  // MACRO CHOICE
  // The macro with the fewest tiles wins, then the one with the fewest unused bits.
  localparam int Macros = 7;
  localparam int MacroDepth[Macros] = '{256, 64, 256, 256, 256, 2048, 128};
  localparam int MacroWidth[Macros] = '{256, 256, 128, 64, 32, 39, 64};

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
      if (in_en && in_we) begin
        mem_q[in_addr] <= in_wdata;
      end
      if (in_en && !in_we) begin
        out_rdata <= mem_q[in_addr];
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
    logic [TileAddrWidth-1:0] tile_addr;
    logic [RowWidth-1:0] row;
    logic [Rows-1:0][Columns*TileWidth-1:0] row_rdata;
    logic read;
    logic read_q;  // macro outputs carry the word read last cycle
    logic [RowWidth-1:0] read_row_q;
    logic [WIDTH-1:0] macro_rdata;
    logic [WIDTH-1:0] hold_q;

    // ADDRESS SPLIT
    assign wdata_padded = (Columns * TileWidth)'(in_wdata);
    assign tile_addr = TileAddrWidth'(in_addr);
    if (Rows > 1) begin : g_row
      assign row = RowWidth'(in_addr >> TileAddrWidth);
    end else begin : g_single_row
      assign row = '0;
    end
    assign read = in_en && !in_we;

    // TILES
    for (genvar r = 0; r < Rows; r++) begin : g_rows
      for (genvar c = 0; c < Columns; c++) begin : g_columns
        cnmp_asap7_sp_tile #(
            .TILE_DEPTH(TileDepth),
            .TILE_WIDTH(TileWidth)
        ) u_tile (
            .clk      (clk),
            .in_ce    (in_en && (row == RowWidth'(r))),
            .in_we    (in_we),
            .in_addr  (tile_addr),
            .in_wdata (wdata_padded[c*TileWidth+:TileWidth]),
            .out_rdata(row_rdata[r][c*TileWidth+:TileWidth])
        );
      end
    end

    // READ DATA
    // The macros do not hold their output after a cycle without a read, so the wrapper
    // keeps the last word in hold_q.
    always_ff @(posedge clk) begin
      read_q <= read;
    end

    always_ff @(posedge clk) begin
      if (read) begin
        read_row_q <= row;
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
