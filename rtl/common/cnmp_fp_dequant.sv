// Four-stage fused dequantizer computing scale * q + bias with one rounding.
module cnmp_fp_dequant (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        en,
    input  logic        in_valid,
    input  logic [31:0] in_scale,
    input  logic [31:0] in_bias,
    input  logic [ 7:0] in_q,
    output logic        out_valid,
    output logic [31:0] out_value
);

  localparam int unsigned LATENCY = 4;
  localparam int unsigned EXP_WIDTH = 8;
  localparam int unsigned FRAC_WIDTH = 23;
  localparam int unsigned MANT_WIDTH = FRAC_WIDTH + 1;
  localparam int unsigned MAGNITUDE_WIDTH = EXP_WIDTH + FRAC_WIDTH;
  localparam int unsigned Q_WIDTH = 8;
  localparam int unsigned PRODUCT_WIDTH = MANT_WIDTH + Q_WIDTH;
  localparam int unsigned GUARD_WIDTH = 8;  // window bits below the product
  localparam int unsigned LOW_WIDTH = PRODUCT_WIDTH + GUARD_WIDTH;
  localparam int unsigned FAR_DISTANCE = 34;  // bias this far above makes the product a sticky bit
  localparam int unsigned WINDOW_WIDTH = 66;  // bias at FAR_DISTANCE - 1, plus carry
  localparam int unsigned SHIFT_WIDTH = 7;
  localparam int unsigned SCALE_WIDTH = 10;  // signed exponent arithmetic
  localparam int unsigned LEFT_WIDTH = 6;
  localparam int unsigned RIGHT_WIDTH = 5;
  localparam int unsigned ROUND_POSITION = WINDOW_WIDTH - MANT_WIDTH - 1;
  localparam logic [EXP_WIDTH-1:0] EXP_MAX = '1;
  localparam logic [31:0] CANONICAL_NAN = 32'h7FC0_0000;

  typedef struct packed {
    logic                  sign;
    logic [EXP_WIDTH-1:0]  exponent;
    logic [FRAC_WIDTH-1:0] fraction;
  } fp32_t;

  typedef struct packed {
    logic                    is_nan;
    logic                    is_inf;
    logic                    inf_sign;
    logic                    product_sign;
    logic                    bias_sign;
    logic [SCALE_WIDTH-1:0]  exponent;      // result exponent for a zero shift
    logic [LOW_WIDTH-1:0]    product;
    logic [WINDOW_WIDTH-1:0] bias;
  } align_t;

  typedef struct packed {
    logic                    is_nan;
    logic                    is_inf;
    logic                    inf_sign;
    logic                    sign;
    logic                    subtract;
    logic [SCALE_WIDTH-1:0]  exponent;
    logic [WINDOW_WIDTH-1:0] total;
  } sum_t;

  typedef struct packed {
    logic                   is_nan;
    logic                   is_inf;
    logic                   inf_sign;
    logic                   sign;
    logic                   is_zero;
    logic [SCALE_WIDTH-1:0] exponent;
    logic [MANT_WIDTH-1:0]  mantissa;
    logic                   round_bit;
    logic                   sticky;
  } normal_t;

  logic [LATENCY-1:0] valid_q;

  align_t align_s1_d;
  align_t align_s1_q;
  sum_t sum_s2_d;
  sum_t sum_s2_q;
  normal_t normal_s3_d;
  normal_t normal_s3_q;
  logic [31:0] result_s4_d;
  logic [31:0] result_s4_q;

  // VALID PIPELINE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (en) begin
      valid_q <= {valid_q[LATENCY-2:0], in_valid};
    end
  end

  // STAGE 1: EXACT PRODUCT AND BIAS ALIGNMENT
  // Both terms are placed in one fixed-point window whose bit 0 sits GUARD_WIDTH bits below
  // the product, so the sum is exact unless one term is far below the other.
  always_comb begin
    fp32_t scale;
    fp32_t bias;
    logic [MANT_WIDTH-1:0] scale_mantissa;
    logic [MANT_WIDTH-1:0] bias_mantissa;
    logic signed [SCALE_WIDTH-1:0] scale_exponent;
    logic signed [SCALE_WIDTH-1:0] bias_exponent;
    logic signed [SCALE_WIDTH-1:0] distance;
    logic signed [SCALE_WIDTH-1:0] offset;
    logic [RIGHT_WIDTH-1:0] right_shift;
    logic [2*MANT_WIDTH-1:0] right_wide;
    logic scale_nan;
    logic bias_nan;
    logic scale_inf;
    logic bias_inf;
    logic q_zero;
    logic product_zero;

    scale = in_scale;
    bias = in_bias;
    scale_mantissa = {scale.exponent != '0, scale.fraction};
    bias_mantissa = {bias.exponent != '0, bias.fraction};
    scale_exponent = (scale.exponent == '0) ? SCALE_WIDTH'(1) : SCALE_WIDTH'(scale.exponent);
    bias_exponent = (bias.exponent == '0) ? SCALE_WIDTH'(1) : SCALE_WIDTH'(bias.exponent);
    scale_nan = (scale.exponent == EXP_MAX) && (scale.fraction != '0);
    bias_nan = (bias.exponent == EXP_MAX) && (bias.fraction != '0);
    scale_inf = (scale.exponent == EXP_MAX) && (scale.fraction == '0);
    bias_inf = (bias.exponent == EXP_MAX) && (bias.fraction == '0);
    q_zero = in_q == '0;
    product_zero = q_zero || (in_scale[MAGNITUDE_WIDTH-1:0] == '0);

    // Special values
    align_s1_d.is_nan = scale_nan | bias_nan | (scale_inf & q_zero) |
        (scale_inf & ~q_zero & bias_inf & (scale.sign ^ bias.sign));
    align_s1_d.is_inf = (scale_inf & ~q_zero) | bias_inf;
    align_s1_d.inf_sign = (scale_inf & ~q_zero) ? scale.sign : bias.sign;
    align_s1_d.product_sign = scale.sign;
    align_s1_d.bias_sign = bias.sign;

    // Window placement
    distance = bias_exponent - scale_exponent;
    if (product_zero) begin
      offset = SCALE_WIDTH'(GUARD_WIDTH);
      align_s1_d.exponent = bias_exponent + SCALE_WIDTH'(WINDOW_WIDTH - 1 - GUARD_WIDTH - FRAC_WIDTH);
      align_s1_d.product = '0;
    end else if (distance >= signed'(SCALE_WIDTH'(FAR_DISTANCE))) begin
      offset = SCALE_WIDTH'(FAR_DISTANCE - 1 + GUARD_WIDTH);
      align_s1_d.exponent = bias_exponent + SCALE_WIDTH'(1);
      align_s1_d.product = LOW_WIDTH'(1);
    end else begin
      offset = distance + SCALE_WIDTH'(GUARD_WIDTH);
      align_s1_d.exponent = scale_exponent + SCALE_WIDTH'(WINDOW_WIDTH - 1 - GUARD_WIDTH - FRAC_WIDTH);
      align_s1_d.product = {
        PRODUCT_WIDTH'(scale_mantissa) * PRODUCT_WIDTH'(in_q), {GUARD_WIDTH{1'b0}}
      };
    end

    // A bias below the window keeps only a sticky bit
    right_shift = (offset < -signed'(SCALE_WIDTH'(MANT_WIDTH))) ? RIGHT_WIDTH'(MANT_WIDTH) :
        RIGHT_WIDTH'(-offset);
    right_wide = {bias_mantissa, {MANT_WIDTH{1'b0}}} >> right_shift;
    if (offset >= 0) begin
      align_s1_d.bias = WINDOW_WIDTH'(bias_mantissa) << offset[LEFT_WIDTH-1:0];
    end else begin
      align_s1_d.bias = WINDOW_WIDTH'(right_wide[2*MANT_WIDTH-1:MANT_WIDTH]);
      align_s1_d.bias[0] = right_wide[MANT_WIDTH] | (|right_wide[MANT_WIDTH-1:0]);
    end
  end

  always_ff @(posedge clk) begin
    if (en && in_valid) begin
      align_s1_q <= align_s1_d;
    end
  end

  // STAGE 2: ADD OR SUBTRACT
  always_comb begin
    logic [WINDOW_WIDTH-1:0] product;
    logic [  WINDOW_WIDTH:0] product_minus_bias;
    logic [WINDOW_WIDTH-1:0] bias_minus_product;

    product = WINDOW_WIDTH'(align_s1_q.product);
    product_minus_bias = {1'b0, product} - {1'b0, align_s1_q.bias};
    bias_minus_product = align_s1_q.bias - product;

    sum_s2_d.is_nan = align_s1_q.is_nan;
    sum_s2_d.is_inf = align_s1_q.is_inf;
    sum_s2_d.inf_sign = align_s1_q.inf_sign;
    sum_s2_d.subtract = align_s1_q.product_sign ^ align_s1_q.bias_sign;
    sum_s2_d.exponent = align_s1_q.exponent;
    if (!sum_s2_d.subtract) begin
      sum_s2_d.sign  = align_s1_q.product_sign;
      sum_s2_d.total = product + align_s1_q.bias;
    end else if (product_minus_bias[WINDOW_WIDTH]) begin
      sum_s2_d.sign  = align_s1_q.bias_sign;
      sum_s2_d.total = bias_minus_product;
    end else begin
      sum_s2_d.sign  = align_s1_q.product_sign;
      sum_s2_d.total = product_minus_bias[WINDOW_WIDTH-1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (en && valid_q[0]) begin
      sum_s2_q <= sum_s2_d;
    end
  end

  // STAGE 3: NORMALIZE
  // The left shift stops where the exponent would fall below 1.
  logic [WINDOW_WIDTH-1:0] limit_s3;
  logic [ SHIFT_WIDTH-1:0] zeros_s3;

  always_comb begin
    limit_s3 = '0;
    if (sum_s2_q.exponent <= SCALE_WIDTH'(WINDOW_WIDTH)) begin
      limit_s3 = WINDOW_WIDTH'(1) << (SCALE_WIDTH'(WINDOW_WIDTH) - sum_s2_q.exponent);
    end
  end

  cnmp_fp_lzc #(
      .WIDTH(WINDOW_WIDTH)
  ) u_lzc (
      .in_value (sum_s2_q.total | limit_s3),
      .out_count(zeros_s3)
  );

  always_comb begin
    logic [WINDOW_WIDTH-1:0] shifted;

    shifted = sum_s2_q.total << zeros_s3;
    normal_s3_d.is_nan = sum_s2_q.is_nan;
    normal_s3_d.is_inf = sum_s2_q.is_inf;
    normal_s3_d.inf_sign = sum_s2_q.inf_sign;
    normal_s3_d.sign = sum_s2_q.sign;
    normal_s3_d.is_zero = sum_s2_q.total == '0;
    normal_s3_d.exponent = sum_s2_q.exponent - SCALE_WIDTH'(zeros_s3);
    normal_s3_d.mantissa = shifted[WINDOW_WIDTH-1:ROUND_POSITION+1];
    normal_s3_d.round_bit = shifted[ROUND_POSITION];
    normal_s3_d.sticky = |shifted[ROUND_POSITION-1:0];
    if (normal_s3_d.is_zero && sum_s2_q.subtract) begin
      normal_s3_d.sign = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (en && valid_q[1]) begin
      normal_s3_q <= normal_s3_d;
    end
  end

  // STAGE 4: ROUND AND PACK
  always_comb begin
    logic round_up;
    logic overflow;
    logic [EXP_WIDTH-1:0] exponent_field;
    logic [MAGNITUDE_WIDTH-1:0] magnitude;

    overflow = normal_s3_q.exponent >= SCALE_WIDTH'(EXP_MAX);
    exponent_field = normal_s3_q.mantissa[MANT_WIDTH-1] ? normal_s3_q.exponent[EXP_WIDTH-1:0] : '0;
    round_up = normal_s3_q.round_bit & (normal_s3_q.sticky | normal_s3_q.mantissa[0]);
    magnitude = {exponent_field, normal_s3_q.mantissa[FRAC_WIDTH-1:0]} + MAGNITUDE_WIDTH'(round_up);

    if (normal_s3_q.is_nan) begin
      result_s4_d = CANONICAL_NAN;
    end else if (normal_s3_q.is_inf) begin
      result_s4_d = {normal_s3_q.inf_sign, EXP_MAX, {FRAC_WIDTH{1'b0}}};
    end else if (overflow && !normal_s3_q.is_zero) begin
      result_s4_d = {normal_s3_q.sign, EXP_MAX, {FRAC_WIDTH{1'b0}}};
    end else begin
      result_s4_d = {normal_s3_q.sign, magnitude};
    end
  end

  always_ff @(posedge clk) begin
    if (en && valid_q[2]) begin
      result_s4_q <= result_s4_d;
    end
  end

  assign out_valid = valid_q[LATENCY-1];
  assign out_value = result_s4_q;

endmodule
