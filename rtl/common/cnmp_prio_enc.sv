// Lowest-index priority encoder built as a balanced tree.
module cnmp_prio_enc #(
    parameter  int N,
    localparam int IdxWidth = (N > 1) ? $clog2(N) : 1
) (
    input  logic [       N-1:0] in_req,
    output logic [IdxWidth-1:0] out_idx,
    output logic                out_valid
);

  localparam int Leaves = 2 ** IdxWidth;

  logic [Leaves-1:0] leaf_valid;

  assign leaf_valid = Leaves'(in_req);

  // Level L has Leaves >> L nodes, each with an L-bit index into its subtree.
  for (genvar level = 1; level <= IdxWidth; level++) begin : g_level
    localparam int Nodes = Leaves >> level;

    logic [Nodes-1:0] valid;
    logic [Nodes-1:0][level-1:0] idx;

    if (level == 1) begin : g_pair
      for (genvar node = 0; node < Nodes; node++) begin : g_node
        assign valid[node] = leaf_valid[2*node] || leaf_valid[2*node+1];
        assign idx[node]   = !leaf_valid[2*node];
      end
    end else begin : g_merge
      for (genvar node = 0; node < Nodes; node++) begin : g_node
        logic low_valid;
        logic high_valid;

        assign low_valid = g_level[level-1].valid[2*node];
        assign high_valid = g_level[level-1].valid[2*node+1];
        assign valid[node] = low_valid || high_valid;
        assign idx[node] = low_valid ? {1'b0, g_level[level-1].idx[2*node]}
                                     : {1'b1, g_level[level-1].idx[2*node+1]};
      end
    end
  end

  assign out_valid = g_level[IdxWidth].valid[0];
  assign out_idx   = g_level[IdxWidth].idx[0];

endmodule
