// Round-robin arbiter with a combinational one-hot grant.
module cnmp_arb_rr #(
    parameter  int N,
    localparam int IdxWidth = (N > 1) ? $clog2(N) : 1
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic [       N-1:0] in_req,
    input  logic                in_advance,
    output logic [       N-1:0] out_grant,
    output logic [IdxWidth-1:0] out_grant_idx,
    output logic                out_valid
);

  logic [N-1:0] mask_q;  // requesters at or after the round-robin pointer
  logic [N-1:0] masked_req;
  logic [IdxWidth-1:0] masked_idx;
  logic masked_valid;
  logic [IdxWidth-1:0] any_idx;
  logic any_valid;
  logic [N-1:0] mask_next;

  // PICK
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

  assign out_valid = any_valid;
  assign out_grant_idx = masked_valid ? masked_idx : any_idx;

  always_comb begin
    out_grant = '0;
    out_grant[out_grant_idx] = any_valid;
  end

  // POINTER
  // After a used grant, the requesters above the winner go first.
  always_comb begin
    for (int i = 0; i < N; i++) begin
      mask_next[i] = (IdxWidth + 1)'(i) > {1'b0, out_grant_idx};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask_q <= '1;
    end else if (in_advance && out_valid) begin
      mask_q <= mask_next;
    end
  end

endmodule
