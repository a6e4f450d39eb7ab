// One-hot pick of the oldest requesting read queue entry from an age matrix.
module cnmp_rank_ds_oldest #(
    parameter int N
) (
    input  logic [N-1:0]        in_req,
    input  logic [N-1:0][N-1:0] in_older,  // bit j of row i set when entry j is older than i
    output logic [N-1:0]        out_sel,
    output logic                out_valid
);

  for (genvar i = 0; i < N; i++) begin : g_entry
    assign out_sel[i] = in_req[i] && !(|(in_req & in_older[i]));
  end

  assign out_valid = |in_req;

endmodule
