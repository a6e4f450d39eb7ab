// Arbiter unit test, round-robin and weighted round-robin at several sizes.
module tb_arb;

  localparam int Cycles = 20000;
  localparam int Harnesses = 7;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int errors[Harnesses];
  int grants[Harnesses];
  bit done[Harnesses];

  always #5 clk = ~clk;

  // RESET
  initial begin
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    forever begin
      repeat ($urandom_range(4000, 8000)) @(negedge clk);
      #2 rst_n = 1'b0;
      repeat ($urandom_range(1, 3)) @(negedge clk);
      rst_n = 1'b1;
    end
  end

  tb_arb_harness #(
      .WEIGHTED(0),
      .N       (1),
      .WEIGHT_W(1),
      .CYCLES  (Cycles)
  ) u_rr_1 (
      .clk   (clk),
      .rst_n (rst_n),
      .errors(errors[0]),
      .grants(grants[0]),
      .done  (done[0])
  );

  tb_arb_harness #(
      .WEIGHTED(0),
      .N       (5),
      .WEIGHT_W(1),
      .CYCLES  (Cycles)
  ) u_rr_5 (
      .clk   (clk),
      .rst_n (rst_n),
      .errors(errors[1]),
      .grants(grants[1]),
      .done  (done[1])
  );

  tb_arb_harness #(
      .WEIGHTED(0),
      .N       (16),
      .WEIGHT_W(1),
      .CYCLES  (Cycles)
  ) u_rr_16 (
      .clk   (clk),
      .rst_n (rst_n),
      .errors(errors[2]),
      .grants(grants[2]),
      .done  (done[2])
  );

  tb_arb_harness #(
      .WEIGHTED(1),
      .N       (1),
      .WEIGHT_W(2),
      .CYCLES  (Cycles)
  ) u_wrr_1 (
      .clk   (clk),
      .rst_n (rst_n),
      .errors(errors[3]),
      .grants(grants[3]),
      .done  (done[3])
  );

  tb_arb_harness #(
      .WEIGHTED(1),
      .N       (3),
      .WEIGHT_W(2),
      .CYCLES  (Cycles)
  ) u_wrr_3 (
      .clk   (clk),
      .rst_n (rst_n),
      .errors(errors[4]),
      .grants(grants[4]),
      .done  (done[4])
  );

  tb_arb_harness #(
      .WEIGHTED(1),
      .N       (12),
      .WEIGHT_W(4),
      .CYCLES  (Cycles)
  ) u_wrr_12 (
      .clk   (clk),
      .rst_n (rst_n),
      .errors(errors[5]),
      .grants(grants[5]),
      .done  (done[5])
  );

  tb_arb_harness #(
      .WEIGHTED(1),
      .N       (16),
      .WEIGHT_W(8),
      .CYCLES  (Cycles)
  ) u_wrr_16 (
      .clk   (clk),
      .rst_n (rst_n),
      .errors(errors[6]),
      .grants(grants[6]),
      .done  (done[6])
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
      $display("harness %0d: %0d grants, %0d errors", i, grants[i], errors[i]);
      total_errors += errors[i];
      if (grants[i] < Cycles / 10) begin
        $display("ERROR harness %0d granted too little", i);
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
