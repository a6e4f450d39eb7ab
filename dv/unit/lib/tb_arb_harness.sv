// Random-request harness for one arbiter against a reference model.
module tb_arb_harness #(
    parameter  bit WEIGHTED,
    parameter  int N,
    parameter  int WEIGHT_W,
    parameter  int CYCLES,
    localparam int IdxWidth = (N > 1) ? $clog2(N) : 1
) (
    input  logic clk,
    input  logic rst_n,
    output int   errors,
    output int   grants,
    output bit   done
);

  logic [N-1:0] in_req;
  logic [N-1:0][WEIGHT_W-1:0] in_weight;
  logic in_advance;
  logic [N-1:0] out_grant;
  logic [IdxWidth-1:0] out_grant_idx;
  logic out_valid;

  int error_count = 0;
  int grant_count = 0;
  bit finished = 1'b0;

  assign errors = error_count;
  assign grants = grant_count;
  assign done   = finished;

  // DUT
  if (WEIGHTED) begin : g_wrr
    cnmp_arb_wrr #(
        .N       (N),
        .WEIGHT_W(WEIGHT_W)
    ) u_dut (
        .clk          (clk),
        .rst_n        (rst_n),
        .in_req       (in_req),
        .in_weight    (in_weight),
        .in_advance   (in_advance),
        .out_grant    (out_grant),
        .out_grant_idx(out_grant_idx),
        .out_valid    (out_valid)
    );
  end else begin : g_rr
    cnmp_arb_rr #(
        .N(N)
    ) u_dut (
        .clk          (clk),
        .rst_n        (rst_n),
        .in_req       (in_req),
        .in_advance   (in_advance),
        .out_grant    (out_grant),
        .out_grant_idx(out_grant_idx),
        .out_valid    (out_valid)
    );
  end

  // STIMULUS
  // Request density changes every phase; weights change now and then, sometimes to zero.
  initial begin
    int req_percent = 50;
    int advance_percent = 80;
    in_req = '0;
    in_advance = 1'b0;
    for (int i = 0; i < N; i++) begin
      in_weight[i] = WEIGHT_W'($urandom());
    end
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      if (cycle % 200 == 0) begin
        req_percent = $urandom_range(100);
        advance_percent = $urandom_range(30, 100);
      end
      if (cycle % 700 == 0) begin
        for (int i = 0; i < N; i++) begin
          in_weight[i] = WEIGHT_W'($urandom());
        end
      end
      @(negedge clk);
      for (int i = 0; i < N; i++) begin
        in_req[i] = ($urandom_range(99) < req_percent);
      end
      in_advance = ($urandom_range(99) < advance_percent);
    end
    @(negedge clk);
    finished = 1'b1;
  end

  // REFERENCE MODEL
  // The turn holder keeps the grant for up to max(weight, 1) grants while it requests.
  // A new turn goes to the first requester after the last turn's holder.
  int next_first;
  int holder;
  int used;
  bit turn_active;

  function automatic int turn_limit(int index);
    if (!WEIGHTED) begin
      return 1;
    end
    return (in_weight[index] == '0) ? 1 : int'(in_weight[index]);
  endfunction

  function automatic int expected_grant();
    if (turn_active && in_req[holder] && used < turn_limit(holder)) begin
      return holder;
    end
    for (int step = 0; step < N; step++) begin
      int index = (next_first + step) % N;
      if (in_req[index]) begin
        return index;
      end
    end
    return -1;
  endfunction

  // CHECK
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_first <= 0;
      holder <= 0;
      used <= 0;
      turn_active <= 1'b0;
    end else begin
      int expected;
      expected = expected_grant();
      if (expected < 0) begin
        if (out_valid || out_grant != '0) begin
          $display("ERROR %m: grant %b with no request", out_grant);
          error_count++;
        end
      end else begin
        if (!out_valid || out_grant != (N'(1) << expected) || int'(out_grant_idx) != expected) begin
          $display("ERROR %m: req %b grant %b idx %0d, expected %0d", in_req, out_grant,
                   out_grant_idx, expected);
          error_count++;
        end
        if (in_advance) begin
          grant_count++;
          if (turn_active && expected == holder && used < turn_limit(
                  holder
              ) && in_req[holder]) begin
            used <= used + 1;
            turn_active <= (used + 1) < turn_limit(holder);
          end else begin
            holder <= expected;
            used <= 1;
            turn_active <= 1 < turn_limit(expected);
            next_first <= (expected + 1) % N;
          end
        end
      end
    end
  end

endmodule
