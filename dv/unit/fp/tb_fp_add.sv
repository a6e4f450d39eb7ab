// Top of the adder unit test.
module tb_fp_add;

  tb_fp_pipe #(
      .UNIT("add"),
      .VECTOR_FILE("dv/tests/cases/fp/add.hex"),
      .OPERANDS(2),
      .LATENCY(3)
  ) harness ();

endmodule
