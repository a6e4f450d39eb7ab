// Top of the dequantizer unit test.
module tb_fp_dequant;

  tb_fp_pipe #(
      .UNIT("dequant"),
      .VECTOR_FILE("dv/tests/cases/fp/dequant.hex"),
      .OPERANDS(3),
      .LATENCY(4)
  ) harness ();

endmodule
