// Reset synchronizer, asserted asynchronously and released after two flops.
module cnmp_rst_sync (
    input  logic clk,
    input  logic in_rst_n,
    output logic out_rst_n
);

  localparam int Stages = 2;

  logic [Stages-1:0] sync_q;

  always_ff @(posedge clk or negedge in_rst_n) begin
    if (!in_rst_n) begin
      sync_q <= '0;
    end else begin
      sync_q <= {sync_q[Stages-2:0], 1'b1};
    end
  end

  assign out_rst_n = sync_q[Stages-1];

endmodule
