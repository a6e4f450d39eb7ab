// Top of the multiplier unit test.
module tb_fp_mul;

  tb_fp_pipe #(
      .UNIT("mul"),
      .VECTOR_FILE("dv/tests/cases/fp/mul.hex"),
      .OPERANDS(2),
      .LATENCY(3)
  ) harness ();

endmodule
