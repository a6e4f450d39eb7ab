// Exact FP16 to FP32 conversion.
module cnmp_fp16_to_fp32 (
    input  logic [15:0] in_value,
    output logic [31:0] out_value
);

  localparam int unsigned HALF_EXP_WIDTH = 5;
  localparam int unsigned HALF_FRAC_WIDTH = 10;
  localparam int unsigned EXP_WIDTH = 8;
  localparam int unsigned FRAC_WIDTH = 23;
  localparam int unsigned ZEROS_WIDTH = 4;
  localparam logic [EXP_WIDTH-1:0] EXP_OFFSET = 8'd112;  // 127 - 15
  localparam logic [31:0] CANONICAL_NAN = 32'h7FC0_0000;

  typedef struct packed {
    logic                       sign;
    logic [HALF_EXP_WIDTH-1:0]  exponent;
    logic [HALF_FRAC_WIDTH-1:0] fraction;
  } fp16_t;

  fp16_t half;
  logic [ZEROS_WIDTH-1:0] zeros;

  assign half = in_value;

  cnmp_fp_lzc #(
      .WIDTH(HALF_FRAC_WIDTH)
  ) u_lzc (
      .in_value (half.fraction),
      .out_count(zeros)
  );

  always_comb begin
    logic [HALF_FRAC_WIDTH-1:0] normalized;

    // Subnormal halves become normal singles
    normalized = half.fraction << (zeros + 1'b1);
    if (half.exponent == '1) begin
      out_value = (half.fraction == '0) ? {half.sign, {EXP_WIDTH{1'b1}}, {FRAC_WIDTH{1'b0}}} :
          CANONICAL_NAN;
    end else if (half.exponent != '0) begin
      out_value = {
        half.sign,
        EXP_OFFSET + EXP_WIDTH'(half.exponent),
        half.fraction,
        {(FRAC_WIDTH - HALF_FRAC_WIDTH) {1'b0}}
      };
    end else if (half.fraction != '0) begin
      out_value = {
        half.sign,
        EXP_OFFSET - EXP_WIDTH'(zeros),
        normalized,
        {(FRAC_WIDTH - HALF_FRAC_WIDTH) {1'b0}}
      };
    end else begin
      out_value = {half.sign, 31'b0};
    end
  end

endmodule
