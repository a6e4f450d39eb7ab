// Handshake and occupancy checks for the show-ahead FIFOs.
module cnmp_fifo_chk #(
    parameter  int WIDTH,
    parameter  int DEPTH,
    localparam int CountWidth = $clog2(DEPTH + 1)
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  in_valid,
    input logic                  in_ready,
    input logic                  out_valid,
    input logic                  out_ready,
    input logic [     WIDTH-1:0] out_data,
    input logic [CountWidth-1:0] out_count
);

  localparam logic [CountWidth-1:0] FullCount = CountWidth'(DEPTH);

  logic push;
  logic pop;

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  // OCCUPANCY
  if ((2 ** CountWidth) > DEPTH + 1) begin : g_range
    a_count_range :
    assert property (@(posedge clk) disable iff (!rst_n) out_count <= FullCount);
  end

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) (out_count == FullCount) |-> !in_ready);

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) (out_count == '0) |-> !out_valid);

  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> out_count == $past(
      out_count
  ) + CountWidth'($past(
      push
  )) - CountWidth'($past(
      pop
  )));

  // THROUGHPUT
  a_ready_unless_full :
  assert property (@(posedge clk) disable iff (!rst_n) (out_count != FullCount) |-> in_ready);

  a_valid_unless_empty :
  assert property (@(posedge clk) disable iff (!rst_n) (out_count != '0) |-> out_valid);

  // OUTPUT HANDSHAKE
  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      (out_valid && !out_ready) |=> out_valid && $stable(
      out_data
  ));

endmodule
