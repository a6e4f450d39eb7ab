// Eleven-stage correctly rounded division of an FP32 sum by a bag length.
module cnmp_fp32_div_len (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        en,
    input  logic        in_valid,
    input  logic [31:0] in_sum,
    input  logic [15:0] in_len,
    output logic        out_valid,
    output logic [31:0] out_mean
);

  localparam int unsigned LATENCY = 11;
  localparam int unsigned EXP_WIDTH = 8;
  localparam int unsigned FRAC_WIDTH = 23;
  localparam int unsigned MANT_WIDTH = FRAC_WIDTH + 1;
  localparam int unsigned MAGNITUDE_WIDTH = EXP_WIDTH + FRAC_WIDTH;
  localparam int unsigned LEN_WIDTH = 16;
  localparam int unsigned SCALE_WIDTH = 10;  // signed exponent arithmetic
  localparam int unsigned MANT_ZEROS_WIDTH = 5;
  localparam int unsigned LEN_ZEROS_WIDTH = 5;

  // Quotient Q = floor(mantissa * 2^17 / divisor) lies in [2^24, 2^26)
  localparam int unsigned QUOTIENT_WIDTH = 26;
  localparam int unsigned DIVIDEND_SHIFT = 17;

  // Reciprocal R ~ 2^34 / divisor from a 256-segment linear table
  localparam int unsigned INDEX_WIDTH = 8;
  localparam int unsigned OFFSET_WIDTH = 7;
  localparam int unsigned BASE_WIDTH = 19;
  localparam int unsigned SLOPE_WIDTH = 12;
  localparam int unsigned SLOPE_FRACTION = 8;
  localparam int unsigned RECIP_WIDTH = 19;
  localparam int unsigned RECIP_FRACTION = 34;

  // First quotient estimate from the top mantissa bits, low bits dropped
  localparam int unsigned MANT_DROP = 6;
  localparam int unsigned ESTIMATE_DROP = 8;
  localparam int unsigned ESTIMATE_WIDTH = 19;

  // First remainder and the correction term
  localparam int unsigned REMAINDER_WIDTH = 27;
  localparam int unsigned REMAINDER_DROP = 8;
  localparam int unsigned RECIP_DROP = 3;
  localparam int unsigned CORRECTION_SHIFT = RECIP_FRACTION - REMAINDER_DROP - RECIP_DROP;
  localparam int unsigned CORRECTION_PRODUCT_WIDTH =
      REMAINDER_WIDTH - REMAINDER_DROP + RECIP_WIDTH - RECIP_DROP + 1;
  localparam int unsigned CORRECTION_WIDTH = 13;

  // Final remainder, known to lie in [-divisor, divisor)
  localparam int unsigned FINAL_WIDTH = 18;

  localparam int unsigned RIGHT_WIDTH = 5;
  localparam logic [EXP_WIDTH-1:0] EXP_MAX = '1;
  localparam logic [31:0] CANONICAL_NAN = 32'h7FC0_0000;

  typedef struct packed {
    logic                  sign;
    logic [EXP_WIDTH-1:0]  exponent;
    logic [FRAC_WIDTH-1:0] fraction;
  } fp32_t;

  // Carried along every stage
  typedef struct packed {
    logic                          is_nan;
    logic                          is_inf;
    logic                          is_zero;
    logic                          sign;
    logic signed [SCALE_WIDTH-1:0] exponent;  // for a quotient with bit 25 set
  } meta_t;

  typedef struct packed {
    meta_t                 meta;
    logic [MANT_WIDTH-1:0] mantissa;
    logic [LEN_WIDTH-1:0]  divisor;
  } operand_t;

  typedef struct packed {
    meta_t                  meta;
    logic [MANT_WIDTH-1:0]  mantissa;
    logic [LEN_WIDTH-1:0]   divisor;
    logic [BASE_WIDTH-1:0]  base;
    logic [SLOPE_WIDTH-1:0] slope;
  } segment_t;

  typedef struct packed {
    meta_t                  meta;
    logic [MANT_WIDTH-1:0]  mantissa;
    logic [LEN_WIDTH-1:0]   divisor;
    logic [RECIP_WIDTH-1:0] recip;
  } recip_t;

  typedef struct packed {
    meta_t                     meta;
    logic [MANT_WIDTH-1:0]     mantissa;
    logic [LEN_WIDTH-1:0]      divisor;
    logic [RECIP_WIDTH-1:0]    recip;
    logic [ESTIMATE_WIDTH-1:0] estimate;
  } estimate_t;

  typedef struct packed {
    meta_t                     meta;
    logic [MANT_WIDTH-1:0]     mantissa;
    logic [LEN_WIDTH-1:0]      divisor;
    logic [RECIP_WIDTH-1:0]    recip;
    logic [ESTIMATE_WIDTH-1:0] estimate;
    logic [ESTIMATE_WIDTH-1:0] product;   // estimate * divisor, low bits
  } product_t;

  typedef struct packed {
    meta_t                      meta;
    logic [MANT_WIDTH-1:0]      mantissa;
    logic [LEN_WIDTH-1:0]       divisor;
    logic [RECIP_WIDTH-1:0]     recip;
    logic [ESTIMATE_WIDTH-1:0]  estimate;
    logic [REMAINDER_WIDTH-1:0] remainder;
  } remainder_t;

  typedef struct packed {
    meta_t                       meta;
    logic [MANT_WIDTH-1:0]       mantissa;
    logic [LEN_WIDTH-1:0]        divisor;
    logic [ESTIMATE_WIDTH-1:0]   estimate;
    logic [CORRECTION_WIDTH-1:0] correction;
  } correction_t;

  typedef struct packed {
    meta_t                     meta;
    logic [MANT_WIDTH-1:0]     mantissa;
    logic [LEN_WIDTH-1:0]      divisor;
    logic [QUOTIENT_WIDTH-1:0] quotient;
  } quotient_t;

  typedef struct packed {
    meta_t                     meta;
    logic                      dividend_bit;    // bit 17 of the dividend
    logic [LEN_WIDTH-1:0]      divisor;
    logic [QUOTIENT_WIDTH-1:0] quotient;
    logic [QUOTIENT_WIDTH-1:0] quotient_minus;
    logic [QUOTIENT_WIDTH-1:0] quotient_plus;
    logic [FINAL_WIDTH-1:0]    product;
  } check_t;

  typedef struct packed {
    meta_t                     meta;
    logic [QUOTIENT_WIDTH-1:0] quotient;
    logic                      inexact;
  } exact_t;

  logic [LATENCY-1:0] valid_q;

  operand_t operand_s1_d;
  operand_t operand_s1_q;
  segment_t segment_s2_d;
  segment_t segment_s2_q;
  recip_t recip_s3_d;
  recip_t recip_s3_q;
  estimate_t estimate_s4_d;
  estimate_t estimate_s4_q;
  product_t product_s5_d;
  product_t product_s5_q;
  remainder_t remainder_s6_d;
  remainder_t remainder_s6_q;
  correction_t correction_s7_d;
  correction_t correction_s7_q;
  quotient_t quotient_s8_d;
  quotient_t quotient_s8_q;
  check_t check_s9_d;
  check_t check_s9_q;
  exact_t exact_s10_d;
  exact_t exact_s10_q;
  logic [31:0] result_s11_d;
  logic [31:0] result_s11_q;

  // VALID PIPELINE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (en) begin
      valid_q <= {valid_q[LATENCY-2:0], in_valid};
    end
  end

  // STAGE 1: NORMALIZE BOTH OPERANDS
  fp32_t sum_s1;
  logic [MANT_WIDTH-1:0] sum_mantissa_s1;
  logic [MANT_ZEROS_WIDTH-1:0] sum_zeros_s1;
  logic [LEN_ZEROS_WIDTH-1:0] len_zeros_s1;

  assign sum_s1 = in_sum;
  assign sum_mantissa_s1 = {sum_s1.exponent != '0, sum_s1.fraction};

  cnmp_fp_lzc #(
      .WIDTH(MANT_WIDTH)
  ) u_sum_lzc (
      .in_value (sum_mantissa_s1),
      .out_count(sum_zeros_s1)
  );

  cnmp_fp_lzc #(
      .WIDTH(LEN_WIDTH)
  ) u_len_lzc (
      .in_value (in_len),
      .out_count(len_zeros_s1)
  );

  always_comb begin
    logic signed [SCALE_WIDTH-1:0] sum_exponent;

    sum_exponent = (sum_s1.exponent == '0) ? SCALE_WIDTH'(1) : SCALE_WIDTH'(sum_s1.exponent);

    // A zero length is an empty bag, whose mean is +0
    operand_s1_d.meta.is_nan = (sum_s1.exponent == EXP_MAX) && (sum_s1.fraction != '0) &&
        (in_len != '0);
    operand_s1_d.meta.is_inf = (sum_s1.exponent == EXP_MAX) && (sum_s1.fraction == '0) &&
        (in_len != '0);
    operand_s1_d.meta.is_zero = (in_sum[MAGNITUDE_WIDTH-1:0] == '0) || (in_len == '0);
    operand_s1_d.meta.sign = sum_s1.sign && (in_len != '0);
    operand_s1_d.meta.exponent = sum_exponent - SCALE_WIDTH'(sum_zeros_s1) +
        SCALE_WIDTH'(len_zeros_s1) - SCALE_WIDTH'(LEN_WIDTH - 1);
    operand_s1_d.mantissa = sum_mantissa_s1 << sum_zeros_s1;
    operand_s1_d.divisor = in_len << len_zeros_s1;
  end

  always_ff @(posedge clk) begin
    if (en && in_valid) begin
      operand_s1_q <= operand_s1_d;
    end
  end

  // STAGE 2: RECIPROCAL TABLE
  logic [ BASE_WIDTH-1:0] base_s2;
  logic [SLOPE_WIDTH-1:0] slope_s2;

  cnmp_fp_recip_table u_table (
      .in_index (operand_s1_q.divisor[LEN_WIDTH-2-:INDEX_WIDTH]),
      .out_base (base_s2),
      .out_slope(slope_s2)
  );

  always_comb begin
    segment_s2_d.meta = operand_s1_q.meta;
    segment_s2_d.mantissa = operand_s1_q.mantissa;
    segment_s2_d.divisor = operand_s1_q.divisor;
    segment_s2_d.base = base_s2;
    segment_s2_d.slope = slope_s2;
  end

  always_ff @(posedge clk) begin
    if (en && valid_q[0]) begin
      segment_s2_q <= segment_s2_d;
    end
  end

  // STAGE 3: INTERPOLATE
  always_comb begin
    logic [SLOPE_WIDTH+OFFSET_WIDTH-1:0] step;

    step = (SLOPE_WIDTH + OFFSET_WIDTH)'(segment_s2_q.slope) *
        (SLOPE_WIDTH + OFFSET_WIDTH)'(segment_s2_q.divisor[OFFSET_WIDTH-1:0]);
    recip_s3_d.meta = segment_s2_q.meta;
    recip_s3_d.mantissa = segment_s2_q.mantissa;
    recip_s3_d.divisor = segment_s2_q.divisor;
    recip_s3_d.recip = segment_s2_q.base - RECIP_WIDTH'(step >> SLOPE_FRACTION);
  end

  always_ff @(posedge clk) begin
    if (en && valid_q[1]) begin
      recip_s3_q <= recip_s3_d;
    end
  end

  // STAGE 4: FIRST QUOTIENT ESTIMATE
  localparam int unsigned TOP_WIDTH = MANT_WIDTH - MANT_DROP;
  localparam int unsigned ESTIMATE_PRODUCT_WIDTH = TOP_WIDTH + RECIP_WIDTH;
  localparam int unsigned ESTIMATE_SHIFT =
      RECIP_FRACTION - DIVIDEND_SHIFT - MANT_DROP + ESTIMATE_DROP;

  always_comb begin
    logic [ESTIMATE_PRODUCT_WIDTH-1:0] product;

    product = ESTIMATE_PRODUCT_WIDTH'(recip_s3_q.mantissa[MANT_WIDTH-1:MANT_DROP]) *
        ESTIMATE_PRODUCT_WIDTH'(recip_s3_q.recip);
    estimate_s4_d.meta = recip_s3_q.meta;
    estimate_s4_d.mantissa = recip_s3_q.mantissa;
    estimate_s4_d.divisor = recip_s3_q.divisor;
    estimate_s4_d.recip = recip_s3_q.recip;
    estimate_s4_d.estimate = ESTIMATE_WIDTH'(product >> ESTIMATE_SHIFT);
  end

  always_ff @(posedge clk) begin
    if (en && valid_q[2]) begin
      estimate_s4_q <= estimate_s4_d;
    end
  end

  // STAGE 5: ESTIMATE TIMES DIVISOR
  // Only the low bits are formed, as the remainder is known to be small.
  always_comb begin
    product_s5_d.meta = estimate_s4_q.meta;
    product_s5_d.mantissa = estimate_s4_q.mantissa;
    product_s5_d.divisor = estimate_s4_q.divisor;
    product_s5_d.recip = estimate_s4_q.recip;
    product_s5_d.estimate = estimate_s4_q.estimate;
    product_s5_d.product = estimate_s4_q.estimate * ESTIMATE_WIDTH'(estimate_s4_q.divisor);
  end

  always_ff @(posedge clk) begin
    if (en && valid_q[3]) begin
      product_s5_q <= product_s5_d;
    end
  end

  // STAGE 6: FIRST REMAINDER
  always_comb begin
    logic [REMAINDER_WIDTH-1:0] dividend;

    dividend = REMAINDER_WIDTH'({product_s5_q.mantissa, {DIVIDEND_SHIFT{1'b0}}});
    remainder_s6_d.meta = product_s5_q.meta;
    remainder_s6_d.mantissa = product_s5_q.mantissa;
    remainder_s6_d.divisor = product_s5_q.divisor;
    remainder_s6_d.recip = product_s5_q.recip;
    remainder_s6_d.estimate = product_s5_q.estimate;
    remainder_s6_d.remainder = dividend -
        REMAINDER_WIDTH'({product_s5_q.product, {ESTIMATE_DROP{1'b0}}});
  end

  always_ff @(posedge clk) begin
    if (en && valid_q[4]) begin
      remainder_s6_q <= remainder_s6_d;
    end
  end

  // STAGE 7: CORRECTION TERM
  // The remainder times the reciprocal is rounded to the nearest integer.
  always_comb begin
    logic signed [CORRECTION_PRODUCT_WIDTH-1:0] product;
    logic signed [REMAINDER_WIDTH-REMAINDER_DROP-1:0] remainder_top;
    logic signed [RECIP_WIDTH-RECIP_DROP:0] recip_top;

    remainder_top = remainder_s6_q.remainder[REMAINDER_WIDTH-1:REMAINDER_DROP];
    recip_top = {1'b0, remainder_s6_q.recip[RECIP_WIDTH-1:RECIP_DROP]};
    product = CORRECTION_PRODUCT_WIDTH'(remainder_top * recip_top) +
        (CORRECTION_PRODUCT_WIDTH'(1) <<< (CORRECTION_SHIFT - 1));
    correction_s7_d.meta = remainder_s6_q.meta;
    correction_s7_d.mantissa = remainder_s6_q.mantissa;
    correction_s7_d.divisor = remainder_s6_q.divisor;
    correction_s7_d.estimate = remainder_s6_q.estimate;
    correction_s7_d.correction = CORRECTION_WIDTH'(product >>> CORRECTION_SHIFT);
  end

  always_ff @(posedge clk) begin
    if (en && valid_q[5]) begin
      correction_s7_q <= correction_s7_d;
    end
  end

  // STAGE 8: REFINED QUOTIENT
  always_comb begin
    quotient_s8_d.meta = correction_s7_q.meta;
    quotient_s8_d.mantissa = correction_s7_q.mantissa;
    quotient_s8_d.divisor = correction_s7_q.divisor;
    quotient_s8_d.quotient = QUOTIENT_WIDTH'({correction_s7_q.estimate, {ESTIMATE_DROP{1'b0}}}) +
        {{(QUOTIENT_WIDTH - CORRECTION_WIDTH) {correction_s7_q.correction[CORRECTION_WIDTH-1]}},
         correction_s7_q.correction};
  end

  always_ff @(posedge clk) begin
    if (en && valid_q[6]) begin
      quotient_s8_q <= quotient_s8_d;
    end
  end

  // STAGE 9: REFINED QUOTIENT TIMES DIVISOR
  always_comb begin
    check_s9_d.meta = quotient_s8_q.meta;
    check_s9_d.dividend_bit = quotient_s8_q.mantissa[0];
    check_s9_d.divisor = quotient_s8_q.divisor;
    check_s9_d.quotient = quotient_s8_q.quotient;
    check_s9_d.quotient_minus = quotient_s8_q.quotient - 1'b1;
    check_s9_d.quotient_plus = quotient_s8_q.quotient + 1'b1;
    check_s9_d.product = quotient_s8_q.quotient[FINAL_WIDTH-1:0] *
        FINAL_WIDTH'(quotient_s8_q.divisor);
  end

  always_ff @(posedge clk) begin
    if (en && valid_q[7]) begin
      check_s9_q <= check_s9_d;
    end
  end

  // STAGE 10: FINAL REMAINDER AND ONE-STEP CORRECTION
  always_comb begin
    logic signed [FINAL_WIDTH-1:0] remainder;
    logic signed [FINAL_WIDTH-1:0] remainder_plus;
    logic signed [FINAL_WIDTH-1:0] remainder_minus;
    logic [FINAL_WIDTH-1:0] dividend;

    dividend = {check_s9_q.dividend_bit, {DIVIDEND_SHIFT{1'b0}}};
    remainder = dividend - check_s9_q.product;
    remainder_plus = dividend - check_s9_q.product + FINAL_WIDTH'(check_s9_q.divisor);
    remainder_minus = dividend - check_s9_q.product - FINAL_WIDTH'(check_s9_q.divisor);
    exact_s10_d.meta = check_s9_q.meta;
    if (remainder < 0) begin
      exact_s10_d.quotient = check_s9_q.quotient_minus;
      exact_s10_d.inexact  = remainder_plus != '0;
    end else if (remainder_minus >= 0) begin
      exact_s10_d.quotient = check_s9_q.quotient_plus;
      exact_s10_d.inexact  = remainder_minus != '0;
    end else begin
      exact_s10_d.quotient = check_s9_q.quotient;
      exact_s10_d.inexact  = remainder != '0;
    end
  end

  always_ff @(posedge clk) begin
    if (en && valid_q[8]) begin
      exact_s10_q <= exact_s10_d;
    end
  end

  // STAGE 11: ROUND AND PACK
  always_comb begin
    logic [QUOTIENT_WIDTH-1:0] aligned;
    logic signed [SCALE_WIDTH-1:0] exponent;
    logic signed [SCALE_WIDTH-1:0] deficit;
    logic [RIGHT_WIDTH-1:0] right_shift;
    logic [2*QUOTIENT_WIDTH-1:0] right_wide;
    logic [MANT_WIDTH-1:0] mantissa;
    logic round_bit;
    logic sticky;
    logic round_up;
    logic [EXP_WIDTH-1:0] exponent_field;
    logic [MAGNITUDE_WIDTH-1:0] magnitude;

    // Put the leading one at bit 25, the dropped bit joins the sticky remainder
    if (exact_s10_q.quotient[QUOTIENT_WIDTH-1]) begin
      aligned  = exact_s10_q.quotient;
      exponent = exact_s10_q.meta.exponent;
    end else begin
      aligned  = exact_s10_q.quotient << 1;
      exponent = exact_s10_q.meta.exponent - SCALE_WIDTH'(1);
    end

    // Subnormal results shift right until the exponent is 1
    deficit = SCALE_WIDTH'(1) - exponent;
    if (exponent >= 1) begin
      right_shift = '0;
    end else if (deficit > signed'(SCALE_WIDTH'(QUOTIENT_WIDTH))) begin
      right_shift = RIGHT_WIDTH'(QUOTIENT_WIDTH);
    end else begin
      right_shift = deficit[RIGHT_WIDTH-1:0];
    end
    right_wide = {aligned, {QUOTIENT_WIDTH{1'b0}}} >> right_shift;
    mantissa = right_wide[2*QUOTIENT_WIDTH-1:QUOTIENT_WIDTH+2];
    round_bit = right_wide[QUOTIENT_WIDTH+1];
    sticky = right_wide[QUOTIENT_WIDTH] | (|right_wide[QUOTIENT_WIDTH-1:0]) | exact_s10_q.inexact;
    round_up = round_bit & (sticky | mantissa[0]);
    exponent_field = mantissa[MANT_WIDTH-1] ? exponent[EXP_WIDTH-1:0] : '0;
    magnitude = {exponent_field, mantissa[FRAC_WIDTH-1:0]} + MAGNITUDE_WIDTH'(round_up);

    if (exact_s10_q.meta.is_nan) begin
      result_s11_d = CANONICAL_NAN;
    end else if (exact_s10_q.meta.is_inf) begin
      result_s11_d = {exact_s10_q.meta.sign, EXP_MAX, {FRAC_WIDTH{1'b0}}};
    end else if (exact_s10_q.meta.is_zero) begin
      result_s11_d = {exact_s10_q.meta.sign, {MAGNITUDE_WIDTH{1'b0}}};
    end else begin
      result_s11_d = {exact_s10_q.meta.sign, magnitude};
    end
  end

  always_ff @(posedge clk) begin
    if (en && valid_q[9]) begin
      result_s11_q <= result_s11_d;
    end
  end

  assign out_valid = valid_q[LATENCY-1];
  assign out_mean  = result_s11_q;

endmodule
