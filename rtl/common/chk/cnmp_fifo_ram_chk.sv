// Internal checks of the RAM-backed FIFO.
module cnmp_fifo_ram_chk #(
    parameter  int DEPTH,
    localparam int CountWidth = $clog2(DEPTH + 1)
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  ram_read,
    input logic                  ram_write,
    input logic                  bypass,
    input logic [CountWidth-1:0] ram_count_q,
    input logic [           1:0] buffer_count_q,
    input logic                  ram_read_valid_q,
    input logic [CountWidth-1:0] count_q
);

  a_read_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n) ram_read |-> ram_count_q != '0);

  a_bypass_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !(bypass && (ram_write || ram_read)));

  a_buffer_range :
  assert property (@(posedge clk) disable iff (!rst_n) buffer_count_q <= 2'd2);

  a_landing_room :
  assert property (@(posedge clk) disable iff (!rst_n) ram_read_valid_q |-> buffer_count_q != 2'd2);

  a_count_sum :
  assert property (@(posedge clk) disable iff (!rst_n)
      count_q == ram_count_q + CountWidth'(ram_read_valid_q) + CountWidth'(buffer_count_q));

endmodule
