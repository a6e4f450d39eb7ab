// Exact BF16 to FP32 conversion.
module cnmp_bf16_to_fp32 (
    input  logic [15:0] in_value,
    output logic [31:0] out_value
);

  localparam logic [31:0] CANONICAL_NAN = 32'h7FC0_0000;

  logic is_nan;

  assign is_nan = (in_value[14:7] == '1) && (in_value[6:0] != '0);
  assign out_value = is_nan ? CANONICAL_NAN : {in_value, 16'h0000};

endmodule
