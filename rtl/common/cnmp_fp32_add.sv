// Three-stage IEEE binary32 adder with round to nearest even.
module cnmp_fp32_add (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        en,
    input  logic        in_valid,
    input  logic [31:0] in_a,
    input  logic [31:0] in_b,
    output logic        out_valid,
    output logic [31:0] out_sum
);

  localparam int unsigned LATENCY = 3;
  localparam int unsigned EXP_WIDTH = 8;
  localparam int unsigned FRAC_WIDTH = 23;
  localparam int unsigned MANT_WIDTH = FRAC_WIDTH + 1;
  localparam int unsigned MAGNITUDE_WIDTH = EXP_WIDTH + FRAC_WIDTH;
  localparam int unsigned EXT_WIDTH = MANT_WIDTH + 3;  // guard, round and sticky
  localparam int unsigned SUM_WIDTH = EXT_WIDTH + 1;
  localparam int unsigned SHIFT_WIDTH = 5;
  localparam logic [EXP_WIDTH-1:0] EXP_MAX = '1;
  localparam logic [31:0] CANONICAL_NAN = 32'h7FC0_0000;

  typedef struct packed {
    logic                  sign;
    logic [EXP_WIDTH-1:0]  exponent;
    logic [FRAC_WIDTH-1:0] fraction;
  } fp32_t;

  typedef struct packed {
    logic                 is_nan;
    logic                 is_inf;
    logic                 inf_sign;
    logic                 sign;
    logic                 subtract;
    logic [EXP_WIDTH-1:0] exponent;
    logic [EXT_WIDTH-1:0] larger;
    logic [EXT_WIDTH-1:0] smaller;   // aligned, sticky in bit 0
    logic [EXT_WIDTH-1:0] limit;     // one-hot stop for the subnormal shift
  } align_t;

  typedef struct packed {
    logic                   is_nan;
    logic                   is_inf;
    logic                   inf_sign;
    logic                   sign;
    logic                   subtract;
    logic [EXP_WIDTH-1:0]   exponent;
    logic [SUM_WIDTH-1:0]   total;
    logic [SHIFT_WIDTH-1:0] shift;
  } sum_t;

  // Shift right with the lost bits folded into bit 0.
  function automatic logic [EXT_WIDTH-1:0] align_right(input logic [MANT_WIDTH-1:0] mantissa,
                                                       input logic [EXP_WIDTH-1:0] distance);
    logic [2*EXT_WIDTH-1:0] wide;
    logic [SHIFT_WIDTH-1:0] amount;
    amount = (distance > EXP_WIDTH'(EXT_WIDTH)) ? SHIFT_WIDTH'(EXT_WIDTH) : distance[SHIFT_WIDTH-1:0];
    wide = {mantissa, 3'b000, {EXT_WIDTH{1'b0}}} >> amount;
    return {wide[2*EXT_WIDTH-1:EXT_WIDTH+1], wide[EXT_WIDTH] | (|wide[EXT_WIDTH-1:0])};
  endfunction

  logic [LATENCY-1:0] valid_q;

  align_t align_s1_d;
  align_t align_s1_q;
  sum_t sum_s2_d;
  sum_t sum_s2_q;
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

  // STAGE 1: CLASSIFY, SWAP AND ALIGN
  always_comb begin
    fp32_t a;
    fp32_t b;
    logic a_denormal;
    logic b_denormal;
    logic [EXP_WIDTH-1:0] a_exponent;
    logic [EXP_WIDTH-1:0] b_exponent;
    logic [MANT_WIDTH-1:0] a_mantissa;
    logic [MANT_WIDTH-1:0] b_mantissa;
    logic a_nan;
    logic b_nan;
    logic a_inf;
    logic b_inf;
    logic swap;
    logic [EXT_WIDTH-1:0] a_aligned;
    logic [EXT_WIDTH-1:0] b_aligned;

    a = in_a;
    b = in_b;
    a_denormal = a.exponent == '0;
    b_denormal = b.exponent == '0;
    a_exponent = a_denormal ? EXP_WIDTH'(1) : a.exponent;
    b_exponent = b_denormal ? EXP_WIDTH'(1) : b.exponent;
    a_mantissa = {~a_denormal, a.fraction};
    b_mantissa = {~b_denormal, b.fraction};
    a_nan = (a.exponent == EXP_MAX) && (a.fraction != '0);
    b_nan = (b.exponent == EXP_MAX) && (b.fraction != '0);
    a_inf = (a.exponent == EXP_MAX) && (a.fraction == '0);
    b_inf = (b.exponent == EXP_MAX) && (b.fraction == '0);

    // Both alignments run beside the magnitude compare.
    swap = in_b[MAGNITUDE_WIDTH-1:0] > in_a[MAGNITUDE_WIDTH-1:0];
    b_aligned = align_right(b_mantissa, a_exponent - b_exponent);
    a_aligned = align_right(a_mantissa, b_exponent - a_exponent);

    align_s1_d.is_nan = a_nan | b_nan | (a_inf & b_inf & (a.sign ^ b.sign));
    align_s1_d.is_inf = a_inf | b_inf;
    align_s1_d.inf_sign = a_inf ? a.sign : b.sign;
    align_s1_d.subtract = a.sign ^ b.sign;
    if (swap) begin
      align_s1_d.sign = b.sign;
      align_s1_d.exponent = b_exponent;
      align_s1_d.larger = {b_mantissa, 3'b000};
      align_s1_d.smaller = a_aligned;
    end else begin
      align_s1_d.sign = a.sign;
      align_s1_d.exponent = a_exponent;
      align_s1_d.larger = {a_mantissa, 3'b000};
      align_s1_d.smaller = b_aligned;
    end

    // The left shift may not take the exponent below 1.
    if (align_s1_d.exponent <= EXP_WIDTH'(EXT_WIDTH)) begin
      align_s1_d.limit = EXT_WIDTH'(1) << (EXP_WIDTH'(EXT_WIDTH) - align_s1_d.exponent);
    end else begin
      align_s1_d.limit = '0;
    end
  end

  always_ff @(posedge clk) begin
    if (en && in_valid) begin
      align_s1_q <= align_s1_d;
    end
  end

  // STAGE 2: ADD AND COUNT LEADING ZEROS
  logic [SHIFT_WIDTH-1:0] sum_s2_zeros;

  always_comb begin
    sum_s2_d.is_nan = align_s1_q.is_nan;
    sum_s2_d.is_inf = align_s1_q.is_inf;
    sum_s2_d.inf_sign = align_s1_q.inf_sign;
    sum_s2_d.sign = align_s1_q.sign;
    sum_s2_d.subtract = align_s1_q.subtract;
    sum_s2_d.exponent = align_s1_q.exponent;
    if (align_s1_q.subtract) begin
      sum_s2_d.total = {1'b0, align_s1_q.larger} - {1'b0, align_s1_q.smaller};
    end else begin
      sum_s2_d.total = {1'b0, align_s1_q.larger} + {1'b0, align_s1_q.smaller};
    end
    sum_s2_d.shift = sum_s2_zeros;
  end

  cnmp_fp_lzc #(
      .WIDTH(EXT_WIDTH)
  ) u_lzc (
      .in_value (sum_s2_d.total[EXT_WIDTH-1:0] | align_s1_q.limit),
      .out_count(sum_s2_zeros)
  );

  always_ff @(posedge clk) begin
    if (en && valid_q[0]) begin
      sum_s2_q <= sum_s2_d;
    end
  end

  // STAGE 3: NORMALIZE, ROUND AND PACK
  always_comb begin
    logic [EXT_WIDTH-1:0] shifted;
    logic [MANT_WIDTH-1:0] mantissa;
    logic round_bit;
    logic sticky;
    logic round_up;
    logic [EXP_WIDTH:0] exponent;
    logic [EXP_WIDTH-1:0] exponent_field;
    logic [MAGNITUDE_WIDTH-1:0] magnitude;
    logic overflow;
    logic sign;

    shifted = sum_s2_q.total[EXT_WIDTH-1:0] << sum_s2_q.shift;
    if (sum_s2_q.total[SUM_WIDTH-1]) begin
      mantissa = sum_s2_q.total[SUM_WIDTH-1:4];
      round_bit = sum_s2_q.total[3];
      sticky = |sum_s2_q.total[2:0];
      exponent = {1'b0, sum_s2_q.exponent} + 1'b1;
    end else begin
      mantissa = shifted[EXT_WIDTH-1:3];
      round_bit = shifted[2];
      sticky = |shifted[1:0];
      exponent = {1'b0, sum_s2_q.exponent} - {{(EXP_WIDTH + 1 - SHIFT_WIDTH) {1'b0}}, sum_s2_q.shift};
    end
    overflow = exponent >= {1'b0, EXP_MAX};
    exponent_field = mantissa[MANT_WIDTH-1] ? exponent[EXP_WIDTH-1:0] : '0;
    round_up = round_bit & (sticky | mantissa[0]);
    magnitude = {exponent_field, mantissa[FRAC_WIDTH-1:0]} + MAGNITUDE_WIDTH'(round_up);

    // Exact cancellation gives +0
    sign = sum_s2_q.sign & ~(sum_s2_q.subtract && (sum_s2_q.total == '0));

    if (sum_s2_q.is_nan) begin
      result_s3_d = CANONICAL_NAN;
    end else if (sum_s2_q.is_inf) begin
      result_s3_d = {sum_s2_q.inf_sign, EXP_MAX, {FRAC_WIDTH{1'b0}}};
    end else if (overflow) begin
      result_s3_d = {sign, EXP_MAX, {FRAC_WIDTH{1'b0}}};
    end else begin
      result_s3_d = {sign, magnitude};
    end
  end

  always_ff @(posedge clk) begin
    if (en && valid_q[1]) begin
      result_s3_q <= result_s3_d;
    end
  end

  assign out_valid = valid_q[LATENCY-1];
  assign out_sum   = result_s3_q;

endmodule
