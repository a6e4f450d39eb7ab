// Weighted round-robin arbiter, up to a requester's weight in grants per turn.
module cnmp_arb_wrr #(
    parameter  int N,
    parameter  int WEIGHT_W,
    localparam int IdxWidth = (N > 1) ? $clog2(N) : 1
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic [       N-1:0]               in_req,
    input  logic [       N-1:0][WEIGHT_W-1:0] in_weight,
    input  logic                              in_advance,
    output logic [       N-1:0]               out_grant,
    output logic [IdxWidth-1:0]               out_grant_idx,
    output logic                              out_valid
);

  logic turn_active_q;  // holder still has grants left in its turn
  logic [IdxWidth-1:0] holder_idx_q;
  logic [WEIGHT_W-1:0] used_q;  // grants taken in the current turn
  logic [N-1:0] mask_q;  // requesters after the holder

  logic [N-1:0] masked_req;
  logic [IdxWidth-1:0] masked_idx;
  logic masked_valid;
  logic [IdxWidth-1:0] any_idx;
  logic any_valid;
  logic [IdxWidth-1:0] next_idx;
  logic [WEIGHT_W-1:0] holder_weight;
  logic [WEIGHT_W-1:0] grant_weight;
  logic stay;
  logic take;
  logic [WEIGHT_W:0] used_next;
  logic [N-1:0] mask_next;

  // NEXT TURN
  assign masked_req = in_req & mask_q;

  cnmp_prio_enc #(
      .N(N)
  ) u_masked_enc (
      .in_req   (masked_req),
      .out_idx  (masked_idx),
      .out_valid(masked_valid)
  );

  cnmp_prio_enc #(
      .N(N)
  ) u_any_enc (
      .in_req   (in_req),
      .out_idx  (any_idx),
      .out_valid(any_valid)
  );

  assign next_idx = masked_valid ? masked_idx : any_idx;

  // GRANT
  // The holder keeps the grant while it requests and has grants left in its turn.
  assign holder_weight = in_weight[holder_idx_q];
  assign stay = turn_active_q && in_req[holder_idx_q] && ({1'b0, used_q} < {1'b0, holder_weight});

  assign out_valid = any_valid;
  assign out_grant_idx = stay ? holder_idx_q : next_idx;

  always_comb begin
    out_grant = '0;
    out_grant[out_grant_idx] = any_valid;
  end

  // TURN STATE
  // A weight of zero is served as a weight of one, so no requester is starved.
  assign take = in_advance && out_valid;
  assign grant_weight = in_weight[out_grant_idx];
  assign used_next = stay ? {1'b0, used_q} + 1'b1 : (WEIGHT_W + 1)'(1);

  always_comb begin
    for (int i = 0; i < N; i++) begin
      mask_next[i] = (IdxWidth + 1)'(i) > {1'b0, next_idx};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      turn_active_q <= 1'b0;
      holder_idx_q <= '0;
      used_q <= '0;
    end else if (take) begin
      turn_active_q <= used_next < {1'b0, grant_weight};
      holder_idx_q <= out_grant_idx;
      used_q <= used_next[WEIGHT_W-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask_q <= '1;
    end else if (take && !stay) begin
      mask_q <= mask_next;
    end
  end

endmodule
