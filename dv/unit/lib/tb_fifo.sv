// FIFO unit test, flop and RAM variants at several sizes with resets under traffic.
module tb_fifo;

  localparam int Cycles = 20000;
  localparam int Harnesses = 9;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int errors[Harnesses];
  int pops[Harnesses];
  bit done[Harnesses];

  always #5 clk = ~clk;

  // RESET
  // The reset is asserted asynchronously at random times while traffic runs.
  initial begin
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    forever begin
      repeat ($urandom_range(3000, 6000)) @(negedge clk);
      #2 rst_n = 1'b0;
      repeat ($urandom_range(1, 3)) @(negedge clk);
      rst_n = 1'b1;
    end
  end

  tb_fifo_harness #(
      .USE_RAM(0),
      .WIDTH  (8),
      .DEPTH  (1),
      .CYCLES (Cycles)
  ) u_flop_1 (
      .clk(clk),
      .rst_n(rst_n),
      .errors(errors[0]),
      .pops(pops[0]),
      .done(done[0])
  );
  tb_fifo_harness #(
      .USE_RAM(0),
      .WIDTH  (8),
      .DEPTH  (2),
      .CYCLES (Cycles)
  ) u_flop_2 (
      .clk(clk),
      .rst_n(rst_n),
      .errors(errors[1]),
      .pops(pops[1]),
      .done(done[1])
  );
  tb_fifo_harness #(
      .USE_RAM(0),
      .WIDTH  (13),
      .DEPTH  (5),
      .CYCLES (Cycles)
  ) u_flop_5 (
      .clk(clk),
      .rst_n(rst_n),
      .errors(errors[2]),
      .pops(pops[2]),
      .done(done[2])
  );
  tb_fifo_harness #(
      .USE_RAM(0),
      .WIDTH  (40),
      .DEPTH  (16),
      .CYCLES (Cycles)
  ) u_flop_16 (
      .clk(clk),
      .rst_n(rst_n),
      .errors(errors[3]),
      .pops(pops[3]),
      .done(done[3])
  );
  tb_fifo_harness #(
      .USE_RAM(1),
      .WIDTH  (8),
      .DEPTH  (2),
      .CYCLES (Cycles)
  ) u_ram_2 (
      .clk(clk),
      .rst_n(rst_n),
      .errors(errors[4]),
      .pops(pops[4]),
      .done(done[4])
  );
  tb_fifo_harness #(
      .USE_RAM(1),
      .WIDTH  (8),
      .DEPTH  (3),
      .CYCLES (Cycles)
  ) u_ram_3 (
      .clk(clk),
      .rst_n(rst_n),
      .errors(errors[5]),
      .pops(pops[5]),
      .done(done[5])
  );
  tb_fifo_harness #(
      .USE_RAM(1),
      .WIDTH  (13),
      .DEPTH  (5),
      .CYCLES (Cycles)
  ) u_ram_5 (
      .clk(clk),
      .rst_n(rst_n),
      .errors(errors[6]),
      .pops(pops[6]),
      .done(done[6])
  );
  tb_fifo_harness #(
      .USE_RAM(1),
      .WIDTH  (40),
      .DEPTH  (16),
      .CYCLES (Cycles)
  ) u_ram_16 (
      .clk(clk),
      .rst_n(rst_n),
      .errors(errors[7]),
      .pops(pops[7]),
      .done(done[7])
  );
  tb_fifo_harness #(
      .USE_RAM(1),
      .WIDTH  (70),
      .DEPTH  (64),
      .CYCLES (Cycles)
  ) u_ram_64 (
      .clk(clk),
      .rst_n(rst_n),
      .errors(errors[8]),
      .pops(pops[8]),
      .done(done[8])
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
    foreach (errors[i]) total_errors += errors[i];
    for (int i = 0; i < Harnesses; i++) begin
      $display("harness %0d: %0d pops, %0d errors", i, pops[i], errors[i]);
      if (pops[i] < Cycles / 10) begin
        $display("ERROR harness %0d moved too little data", i);
        total_errors++;
      end
    end
    if (total_errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $fatal(1, "TEST FAILED: %0d errors", total_errors);
    end
    $finish;
  end

endmodule
