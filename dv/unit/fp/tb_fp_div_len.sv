// Top of the mean divider unit test.
module tb_fp_div_len;

  tb_fp_pipe #(
      .UNIT("div_len"),
      .VECTOR_FILE("dv/tests/cases/fp/div_len.hex"),
      .OPERANDS(2),
      .LATENCY(11)
  ) harness ();

endmodule
