// Vector test of the FP16 and BF16 to FP32 converters.
module tb_fp_convert;

  localparam int unsigned MAX_VECTORS = 8192;
  localparam int unsigned WORDS = 2;
  localparam int unsigned MAX_ERRORS = 10;

  logic clk;
  logic [15:0] half;
  logic [31:0] half_single;
  logic [15:0] bfloat;
  logic [31:0] bfloat_single;

  logic [31:0] vectors[1 + MAX_VECTORS * WORDS];
  int unsigned errors = 0;
  int unsigned checked = 0;
  longint unsigned cycle = 0;
  bit done = 1'b0;

  cnmp_fp16_to_fp32 half_convert (
      .in_value (half),
      .out_value(half_single)
  );

  cnmp_bf16_to_fp32 bfloat_convert (
      .in_value (bfloat),
      .out_value(bfloat_single)
  );

  // CLOCK AND WATCHDOG
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > 64'(4 * MAX_VECTORS)) begin
      $fatal(1, "watchdog after %0d cycles", cycle);
    end
  end

  // CHECKS
  task automatic run_file(input string file, input bit is_half);
    int unsigned count;
    logic [31:0] expected;
    logic [31:0] result;

    vectors = '{default: '0};
    $readmemh(file, vectors);
    count = vectors[0];
    if (count == 0 || count > MAX_VECTORS) begin
      $fatal(1, "bad vector count %0d in %s", count, file);
    end
    for (int unsigned index = 0; index < count; index++) begin
      half = vectors[1+index*WORDS][15:0];
      bfloat = vectors[1+index*WORDS][15:0];
      expected = vectors[2+index*WORDS];
      @(posedge clk);
      result = is_half ? half_single : bfloat_single;
      checked++;
      if (result !== expected) begin
        errors++;
        $display("ERROR: %s input %04x: got %08x, expected %08x", file, half, result, expected);
        if (errors >= MAX_ERRORS) begin
          $fatal(1, "too many mismatches");
        end
      end
    end
  endtask

  initial begin
    half   = '0;
    bfloat = '0;
    run_file("dv/tests/cases/fp/fp16.hex", 1'b1);
    run_file("dv/tests/cases/fp/bf16.hex", 1'b0);
    if (errors != 0) begin
      $fatal(1, "%0d of %0d conversions failed", errors, checked);
    end
    $display("convert: %0d conversions checked", checked);
    done = 1'b1;
    $finish;
  end

  // The pass line comes last, after the simulator's own finish message.
  final begin
    if (done && errors == 0) begin
      $display("TEST PASSED");
    end
  end

endmodule
