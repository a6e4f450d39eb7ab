// Single-port RAM, behavioral model.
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

  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge clk) begin
    if (in_en && in_we) begin
      mem[in_addr] <= in_wdata;
    end
    if (in_en && !in_we) begin
      out_rdata <= mem[in_addr];
    end
  end

endmodule
