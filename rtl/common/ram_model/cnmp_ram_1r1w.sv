// Two-port RAM with one read and one write port, behavioral model.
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

  logic [WIDTH-1:0] mem[DEPTH];

  // A read of the address written in the same cycle returns the old word.
  always_ff @(posedge clk) begin
    if (in_we) begin
      mem[in_waddr] <= in_wdata;
    end
    if (in_re) begin
      out_rdata <= mem[in_raddr];
    end
  end

endmodule
