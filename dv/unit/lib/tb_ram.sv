// RAM wrapper unit test at every size the two tops use, plus flop-mapped and ragged sizes.
module tb_ram;

  typedef struct packed {
    logic two_port;
    logic [15:0] depth;
    logic [15:0] width;
  } shape_t;

  // SHAPES
  localparam int Harnesses = 13;
  localparam int Passes = 4;
  localparam shape_t Shapes[Harnesses] = '{
      '{1'b0, 16'd256, 16'd512},  // host merge slot bank, rank accumulator half bank
      '{1'b1, 16'd128, 16'd512},  // rank return buffer
      '{1'b1, 16'd128, 16'd640},  // rank mailbox
      '{1'b1, 16'd2048, 16'd80},  // host order trace
      '{1'b1, 16'd256, 16'd512},  // host prefetch bank
      '{1'b1, 16'd16, 16'd573},  // channel port chunk buffer, in cnmp_fifo_ram
      '{1'b1, 16'd16, 16'd362},  // next descriptor of each tenant
      '{1'b0, 16'd64, 16'd32},  // flops
      '{1'b1, 16'd8, 16'd16},  // flops
      '{1'b0, 16'd64, 16'd100},  // ragged width
      '{1'b0, 16'd300, 16'd40},  // ragged depth
      '{1'b1, 16'd64, 16'd80},  // ragged width
      '{1'b1, 16'd100, 16'd46}  // ragged depth
  };

  // The random phase runs long enough to touch each row about four more times.
  function automatic int random_cycles(shape_t shape);
    return (int'(shape.depth) * 8 > 6000) ? int'(shape.depth) * 8 : 6000;
  endfunction

  function automatic int total_cycles(shape_t shape);
    int sweep = shape.two_port ? 1 : 2;
    return int'(shape.depth) * (Passes * sweep + 2) + random_cycles(shape) + 2;
  endfunction

  function automatic int watchdog_cycles();
    int longest = 0;
    foreach (Shapes[i]) begin
      longest = (total_cycles(Shapes[i]) > longest) ? total_cycles(Shapes[i]) : longest;
    end
    return 2 * longest;
  endfunction

  logic clk = 1'b0;
  int errors[Harnesses];
  int cycles[Harnesses];
  bit done[Harnesses];

  always #5 clk = ~clk;

  // HARNESSES
  for (genvar i = 0; i < Harnesses; i++) begin : g_shape
    tb_ram_harness #(
        .TWO_PORT     (Shapes[i].two_port),
        .WIDTH        (int'(Shapes[i].width)),
        .DEPTH        (int'(Shapes[i].depth)),
        .PASSES       (Passes),
        .RANDOM_CYCLES(random_cycles(Shapes[i]))
    ) u_harness (
        .clk   (clk),
        .errors(errors[i]),
        .cycles(cycles[i]),
        .done  (done[i])
    );
  end

  // RESULT
  initial begin
    int total_errors = 0;
    int finished = 0;
    int elapsed = 0;
    while (finished < Harnesses) begin
      @(posedge clk);
      elapsed++;
      if (elapsed > watchdog_cycles()) begin
        $fatal(1, "TEST FAILED: watchdog after %0d cycles", elapsed);
      end
      finished = 0;
      foreach (done[i]) finished += int'(done[i]);
    end
    for (int i = 0; i < Harnesses; i++) begin
      total_errors += errors[i];
      if (cycles[i] != total_cycles(Shapes[i])) begin
        $display("ERROR harness %0d ran %0d cycles", i, cycles[i]);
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
