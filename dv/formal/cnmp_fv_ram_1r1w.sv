// Formal model of the two-port RAM that keeps only the low bits of each word.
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

  localparam int KeptWidth = (WIDTH < 8) ? WIDTH : 8;

  // The bits above the kept ones are left undriven and read back as free values, so a proof
  // over this model holds for any data the RAM returns there.
  logic [KeptWidth-1:0] mem[DEPTH];
  logic [KeptWidth-1:0] kept_q;
  logic [WIDTH-1:0] free_bits;

  always_ff @(posedge clk) begin
    if (in_we) begin
      mem[in_waddr] <= in_wdata[KeptWidth-1:0];
    end
    if (in_re) begin
      kept_q <= mem[in_raddr];
    end
  end

  if (WIDTH > KeptWidth) begin : g_wide
    assign out_rdata = {free_bits[WIDTH-1:KeptWidth], kept_q};
  end else begin : g_narrow
    assign out_rdata = kept_q;
  end

endmodule
