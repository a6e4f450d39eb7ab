// RAM wrapper unit test at the sizes the design uses, plus flop-mapped and ragged sizes.
module tb_ram;

  localparam int Cycles = 6000;
  localparam int Harnesses = 12;

  logic clk = 1'b0;
  int errors[Harnesses];
  int reads[Harnesses];
  bit done[Harnesses];

  always #5 clk = ~clk;

  // SIZES
  // Depth x width: 1rw 256x512, 256x1024; 1r1w 128x512, 128x640, 1024x80, 512x512.
  tb_ram_harness #(
      .TWO_PORT(0),
      .WIDTH   (512),
      .DEPTH   (256),
      .CYCLES  (Cycles)
  ) u_1rw_256x512 (
      .clk   (clk),
      .errors(errors[0]),
      .reads (reads[0]),
      .done  (done[0])
  );

  tb_ram_harness #(
      .TWO_PORT(0),
      .WIDTH   (1024),
      .DEPTH   (256),
      .CYCLES  (Cycles)
  ) u_1rw_256x1024 (
      .clk   (clk),
      .errors(errors[1]),
      .reads (reads[1]),
      .done  (done[1])
  );

  tb_ram_harness #(
      .TWO_PORT(1),
      .WIDTH   (512),
      .DEPTH   (128),
      .CYCLES  (Cycles)
  ) u_1r1w_128x512 (
      .clk   (clk),
      .errors(errors[2]),
      .reads (reads[2]),
      .done  (done[2])
  );

  tb_ram_harness #(
      .TWO_PORT(1),
      .WIDTH   (640),
      .DEPTH   (128),
      .CYCLES  (Cycles)
  ) u_1r1w_128x640 (
      .clk   (clk),
      .errors(errors[3]),
      .reads (reads[3]),
      .done  (done[3])
  );

  tb_ram_harness #(
      .TWO_PORT(1),
      .WIDTH   (80),
      .DEPTH   (1024),
      .CYCLES  (Cycles)
  ) u_1r1w_1024x80 (
      .clk   (clk),
      .errors(errors[4]),
      .reads (reads[4]),
      .done  (done[4])
  );

  tb_ram_harness #(
      .TWO_PORT(1),
      .WIDTH   (512),
      .DEPTH   (512),
      .CYCLES  (Cycles)
  ) u_1r1w_512x512 (
      .clk   (clk),
      .errors(errors[5]),
      .reads (reads[5]),
      .done  (done[5])
  );

  tb_ram_harness #(
      .TWO_PORT(0),
      .WIDTH   (32),
      .DEPTH   (64),
      .CYCLES  (Cycles)
  ) u_1rw_64x32 (
      .clk   (clk),
      .errors(errors[6]),
      .reads (reads[6]),
      .done  (done[6])
  );

  tb_ram_harness #(
      .TWO_PORT(1),
      .WIDTH   (16),
      .DEPTH   (8),
      .CYCLES  (Cycles)
  ) u_1r1w_8x16 (
      .clk   (clk),
      .errors(errors[7]),
      .reads (reads[7]),
      .done  (done[7])
  );

  tb_ram_harness #(
      .TWO_PORT(0),
      .WIDTH   (100),
      .DEPTH   (64),
      .CYCLES  (Cycles)
  ) u_1rw_64x100 (
      .clk   (clk),
      .errors(errors[8]),
      .reads (reads[8]),
      .done  (done[8])
  );

  tb_ram_harness #(
      .TWO_PORT(0),
      .WIDTH   (40),
      .DEPTH   (300),
      .CYCLES  (Cycles)
  ) u_1rw_300x40 (
      .clk   (clk),
      .errors(errors[9]),
      .reads (reads[9]),
      .done  (done[9])
  );

  tb_ram_harness #(
      .TWO_PORT(1),
      .WIDTH   (80),
      .DEPTH   (64),
      .CYCLES  (Cycles)
  ) u_1r1w_64x80 (
      .clk   (clk),
      .errors(errors[10]),
      .reads (reads[10]),
      .done  (done[10])
  );

  tb_ram_harness #(
      .TWO_PORT(1),
      .WIDTH   (46),
      .DEPTH   (100),
      .CYCLES  (Cycles)
  ) u_1r1w_100x46 (
      .clk   (clk),
      .errors(errors[11]),
      .reads (reads[11]),
      .done  (done[11])
  );

  // RESULT
  initial begin
    int total_errors = 0;
    int finished = 0;
    while (finished < Harnesses) begin
      @(posedge clk);
      finished = 0;
      foreach (done[i]) finished += int'(done[i]);
    end
    for (int i = 0; i < Harnesses; i++) begin
      $display("harness %0d: %0d reads, %0d errors", i, reads[i], errors[i]);
      total_errors += errors[i];
      if (reads[i] < Cycles / 20) begin
        $display("ERROR harness %0d read too little", i);
        total_errors++;
      end
    end
    if (total_errors != 0) begin
      $fatal(1, "TEST FAILED: %0d errors", total_errors);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
