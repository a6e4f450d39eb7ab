// Address range checks for the RAM wrappers.
module cnmp_ram_chk #(
    parameter  int DEPTH,
    localparam int AddrWidth = $clog2(DEPTH)
) (
    input logic                 clk,
    input logic                 in_read,
    input logic [AddrWidth-1:0] in_read_addr,
    input logic                 in_write,
    input logic [AddrWidth-1:0] in_write_addr
);

  a_read_in_range :
  assert property (@(posedge clk) in_read |-> {1'b0, in_read_addr} < (AddrWidth + 1)'(DEPTH));

  a_write_in_range :
  assert property (@(posedge clk) in_write |-> {1'b0, in_write_addr} < (AddrWidth + 1)'(DEPTH));

  a_read_addr_known :
  assert property (@(posedge clk) in_read |-> !$isunknown(in_read_addr));

  a_write_addr_known :
  assert property (@(posedge clk) in_write |-> !$isunknown(in_write_addr));

endmodule
