// Grant checks for the round-robin arbiters.
module cnmp_arb_chk #(
    parameter  int N,
    parameter  int MAX_WAIT,
    localparam int IdxWidth = (N > 1) ? $clog2(N) : 1
) (
    input logic                clk,
    input logic                rst_n,
    input logic [       N-1:0] in_req,
    input logic                in_advance,
    input logic [       N-1:0] out_grant,
    input logic [IdxWidth-1:0] out_grant_idx,
    input logic                out_valid
);

  localparam int WaitWidth = $clog2(MAX_WAIT + 2);

  // GRANT
  a_grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(out_grant));

  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (out_grant & ~in_req) == '0);

  a_work_conserving :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == (in_req != '0));

  a_valid_grant :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == (out_grant != '0));

  a_grant_idx :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> out_grant[out_grant_idx]);

  // STARVATION
  // Count grants used by others while a requester waits with its request held.
  for (genvar i = 0; i < N; i++) begin : g_wait
    logic [WaitWidth-1:0] wait_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wait_q <= '0;
      end else if (!in_req[i] || (in_advance && out_grant[i])) begin
        wait_q <= '0;
      end else if (in_advance && out_valid && (wait_q <= WaitWidth'(MAX_WAIT))) begin
        wait_q <= wait_q + 1'b1;
      end
    end

    a_bounded_wait :
    assert property (@(posedge clk) disable iff (!rst_n) wait_q <= WaitWidth'(MAX_WAIT));
  end

endmodule
