// Leading zero counter with a logarithmic search.
module cnmp_fp_lzc #(
    parameter int unsigned WIDTH = 32,
    localparam int unsigned LEVELS = $clog2(WIDTH + 1),
    localparam int unsigned COUNT_WIDTH = LEVELS
) (
    input  logic [      WIDTH-1:0] in_value,
    output logic [COUNT_WIDTH-1:0] out_count
);

  localparam int unsigned PADDED_WIDTH = 2 ** LEVELS;
  localparam int unsigned PAD_WIDTH = PADDED_WIDTH - WIDTH;

  // A one below the value stops the search at WIDTH for an all-zero input.
  logic [PADDED_WIDTH-1:0] padded;

  always_comb begin
    logic [PADDED_WIDTH-1:0] window;
    int unsigned step;

    padded = PADDED_WIDTH'({in_value, 1'b1}) << (PAD_WIDTH - 1);
    window = padded;
    out_count = '0;
    for (int unsigned level = 0; level < LEVELS; level++) begin
      step = PADDED_WIDTH >> (level + 1);
      if ((window >> (PADDED_WIDTH - step)) == '0) begin
        out_count[LEVELS-1-level] = 1'b1;
        window = window << step;
      end
    end
  end

endmodule
