// Three-stage IEEE binary32 multiplier with round to nearest even.
module cnmp_fp32_mul (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        en,
    input  logic        in_valid,
    input  logic [31:0] in_a,
    input  logic [31:0] in_b,
    output logic        out_valid,
    output logic [31:0] out_product
);

  localparam int unsigned LATENCY = 3;
  localparam int unsigned EXP_WIDTH = 8;
  localparam int unsigned FRAC_WIDTH = 23;
  localparam int unsigned MANT_WIDTH = FRAC_WIDTH + 1;
  localparam int unsigned MAGNITUDE_WIDTH = EXP_WIDTH + FRAC_WIDTH;
  localparam int unsigned HALF_WIDTH = MANT_WIDTH / 2;
  localparam int unsigned PRODUCT_WIDTH = 2 * MANT_WIDTH;
  localparam int unsigned ZEROS_WIDTH = 5;  // leading zeros of one mantissa
  localparam int unsigned SHIFT_WIDTH = 6;
  localparam int unsigned SCALE_WIDTH = 11;  // signed exponent arithmetic
  localparam logic [EXP_WIDTH-1:0] EXP_MAX = '1;
  localparam int signed EXP_BIAS = 127;
  localparam logic [31:0] CANONICAL_NAN = 32'h7FC0_0000;

  typedef struct packed {
    logic                  sign;
    logic [EXP_WIDTH-1:0]  exponent;
    logic [FRAC_WIDTH-1:0] fraction;
  } fp32_t;

  typedef struct packed {
    logic                    is_nan;
    logic                    is_inf;
    logic                    is_zero;
    logic                    sign;
    logic                    shift_left;
    logic [SHIFT_WIDTH-1:0]  shift;
    logic [EXP_WIDTH:0]      exponent;    // at least 1, before the carry frame
    logic [2*HALF_WIDTH-1:0] low_low;
    logic [2*HALF_WIDTH-1:0] low_high;
    logic [2*HALF_WIDTH-1:0] high_low;
    logic [2*HALF_WIDTH-1:0] high_high;
  } partial_t;

  typedef struct packed {
    logic                     is_nan;
    logic                     is_inf;
    logic                     is_zero;
    logic                     sign;
    logic                     shift_left;
    logic [SHIFT_WIDTH-1:0]   shift;
    logic [EXP_WIDTH:0]       exponent;
    logic [PRODUCT_WIDTH-1:0] product;
  } product_t;

  logic [LATENCY-1:0] valid_q;

  partial_t partial_s1_d;
  partial_t partial_s1_q;
  product_t product_s2_d;
  product_t product_s2_q;
  logic [31:0] result_s3_d;
  logic [31:0] result_s3_q;

  // VALID PIPELINE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (en) begin
      valid_q <= {valid_q[LATENCY-2:0], in_valid};
    end
  end

  // STAGE 1: PARTIAL PRODUCTS AND EXPONENT
  fp32_t a_s1;
  fp32_t b_s1;
  logic [MANT_WIDTH-1:0] a_mantissa_s1;
  logic [MANT_WIDTH-1:0] b_mantissa_s1;
  logic [ZEROS_WIDTH-1:0] a_zeros_s1;
  logic [ZEROS_WIDTH-1:0] b_zeros_s1;

  assign a_s1 = in_a;
  assign b_s1 = in_b;
  assign a_mantissa_s1 = {a_s1.exponent != '0, a_s1.fraction};
  assign b_mantissa_s1 = {b_s1.exponent != '0, b_s1.fraction};

  cnmp_fp_lzc #(
      .WIDTH(MANT_WIDTH)
  ) u_a_lzc (
      .in_value (a_mantissa_s1),
      .out_count(a_zeros_s1)
  );

  cnmp_fp_lzc #(
      .WIDTH(MANT_WIDTH)
  ) u_b_lzc (
      .in_value (b_mantissa_s1),
      .out_count(b_zeros_s1)
  );

  always_comb begin
    logic a_nan;
    logic b_nan;
    logic a_inf;
    logic b_inf;
    logic a_zero;
    logic b_zero;
    logic signed [SCALE_WIDTH-1:0] a_exponent;
    logic signed [SCALE_WIDTH-1:0] b_exponent;
    logic signed [SCALE_WIDTH-1:0] zeros;
    logic signed [SCALE_WIDTH-1:0] headroom;
    logic signed [SCALE_WIDTH-1:0] right_shift;

    a_nan = (a_s1.exponent == EXP_MAX) && (a_s1.fraction != '0);
    b_nan = (b_s1.exponent == EXP_MAX) && (b_s1.fraction != '0);
    a_inf = (a_s1.exponent == EXP_MAX) && (a_s1.fraction == '0);
    b_inf = (b_s1.exponent == EXP_MAX) && (b_s1.fraction == '0);
    a_zero = in_a[MAGNITUDE_WIDTH-1:0] == '0;
    b_zero = in_b[MAGNITUDE_WIDTH-1:0] == '0;

    partial_s1_d.is_nan = a_nan | b_nan | (a_inf & b_zero) | (b_inf & a_zero);
    partial_s1_d.is_inf = a_inf | b_inf;
    partial_s1_d.is_zero = a_zero | b_zero;
    partial_s1_d.sign = a_s1.sign ^ b_s1.sign;

    // Normalize by the input leading zeros unless that takes the exponent below 1.
    a_exponent = (a_s1.exponent == '0) ? SCALE_WIDTH'(1) : SCALE_WIDTH'(a_s1.exponent);
    b_exponent = (b_s1.exponent == '0) ? SCALE_WIDTH'(1) : SCALE_WIDTH'(b_s1.exponent);
    zeros = SCALE_WIDTH'(a_zeros_s1) + SCALE_WIDTH'(b_zeros_s1);
    headroom = a_exponent + b_exponent - SCALE_WIDTH'(EXP_BIAS + 1);
    right_shift = -headroom;
    if (headroom >= zeros) begin
      partial_s1_d.shift_left = 1'b1;
      partial_s1_d.shift = zeros[SHIFT_WIDTH-1:0];
      partial_s1_d.exponent = (EXP_WIDTH + 1)'(headroom + SCALE_WIDTH'(1) - zeros);
    end else if (headroom >= 0) begin
      partial_s1_d.shift_left = 1'b1;
      partial_s1_d.shift = headroom[SHIFT_WIDTH-1:0];
      partial_s1_d.exponent = (EXP_WIDTH + 1)'(1);
    end else begin
      partial_s1_d.shift_left = 1'b0;
      partial_s1_d.shift = (right_shift > SCALE_WIDTH'(PRODUCT_WIDTH)) ?
          SHIFT_WIDTH'(PRODUCT_WIDTH) : right_shift[SHIFT_WIDTH-1:0];
      partial_s1_d.exponent = (EXP_WIDTH + 1)'(1);
    end

    partial_s1_d.low_low = a_mantissa_s1[HALF_WIDTH-1:0] * b_mantissa_s1[HALF_WIDTH-1:0];
    partial_s1_d.low_high = a_mantissa_s1[HALF_WIDTH-1:0] * b_mantissa_s1[MANT_WIDTH-1:HALF_WIDTH];
    partial_s1_d.high_low = a_mantissa_s1[MANT_WIDTH-1:HALF_WIDTH] * b_mantissa_s1[HALF_WIDTH-1:0];
    partial_s1_d.high_high =
        a_mantissa_s1[MANT_WIDTH-1:HALF_WIDTH] * b_mantissa_s1[MANT_WIDTH-1:HALF_WIDTH];
  end

  always_ff @(posedge clk) begin
    if (en && in_valid) begin
      partial_s1_q <= partial_s1_d;
    end
  end

  // STAGE 2: SUM PARTIAL PRODUCTS
  always_comb begin
    logic [PRODUCT_WIDTH-1:0] middle;

    middle = (PRODUCT_WIDTH'(partial_s1_q.low_high) + PRODUCT_WIDTH'(partial_s1_q.high_low))
        << HALF_WIDTH;
    product_s2_d.is_nan = partial_s1_q.is_nan;
    product_s2_d.is_inf = partial_s1_q.is_inf;
    product_s2_d.is_zero = partial_s1_q.is_zero;
    product_s2_d.sign = partial_s1_q.sign;
    product_s2_d.shift_left = partial_s1_q.shift_left;
    product_s2_d.shift = partial_s1_q.shift;
    product_s2_d.exponent = partial_s1_q.exponent;
    product_s2_d.product = {partial_s1_q.high_high, partial_s1_q.low_low} + middle;
  end

  always_ff @(posedge clk) begin
    if (en && valid_q[0]) begin
      product_s2_q <= product_s2_d;
    end
  end

  // STAGE 3: NORMALIZE, ROUND AND PACK
  always_comb begin
    logic [2*PRODUCT_WIDTH-1:0] right_wide;
    logic [PRODUCT_WIDTH-1:0] shifted;
    logic lost;
    logic [MANT_WIDTH-1:0] mantissa;
    logic round_bit;
    logic sticky;
    logic round_up;
    logic [EXP_WIDTH:0] exponent;
    logic [EXP_WIDTH-1:0] exponent_field;
    logic [MAGNITUDE_WIDTH-1:0] magnitude;
    logic overflow;

    right_wide = {product_s2_q.product, {PRODUCT_WIDTH{1'b0}}} >> product_s2_q.shift;
    if (product_s2_q.shift_left) begin
      shifted = product_s2_q.product << product_s2_q.shift;
      lost = 1'b0;
    end else begin
      shifted = right_wide[2*PRODUCT_WIDTH-1:PRODUCT_WIDTH];
      lost = |right_wide[PRODUCT_WIDTH-1:0];
    end

    // The product lies in [1, 4), so pick the frame by its top bit.
    if (shifted[PRODUCT_WIDTH-1]) begin
      mantissa = shifted[PRODUCT_WIDTH-1:MANT_WIDTH];
      round_bit = shifted[MANT_WIDTH-1];
      sticky = |shifted[MANT_WIDTH-2:0];
      exponent = product_s2_q.exponent + 1'b1;
    end else begin
      mantissa = shifted[PRODUCT_WIDTH-2:MANT_WIDTH-1];
      round_bit = shifted[MANT_WIDTH-2];
      sticky = (|shifted[MANT_WIDTH-3:0]) | lost;
      exponent = product_s2_q.exponent;
    end
    overflow = exponent >= {1'b0, EXP_MAX};
    exponent_field = mantissa[MANT_WIDTH-1] ? exponent[EXP_WIDTH-1:0] : '0;
    round_up = round_bit & (sticky | mantissa[0]);
    magnitude = {exponent_field, mantissa[FRAC_WIDTH-1:0]} + MAGNITUDE_WIDTH'(round_up);

    if (product_s2_q.is_nan) begin
      result_s3_d = CANONICAL_NAN;
    end else if (product_s2_q.is_inf || overflow) begin
      result_s3_d = {product_s2_q.sign, EXP_MAX, {FRAC_WIDTH{1'b0}}};
    end else if (product_s2_q.is_zero) begin
      result_s3_d = {product_s2_q.sign, {MAGNITUDE_WIDTH{1'b0}}};
    end else begin
      result_s3_d = {product_s2_q.sign, magnitude};
    end
  end

  always_ff @(posedge clk) begin
    if (en && valid_q[1]) begin
      result_s3_q <= result_s3_d;
    end
  end

  assign out_valid   = valid_q[LATENCY-1];
  assign out_product = result_s3_q;

endmodule
