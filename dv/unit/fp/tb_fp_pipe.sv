// Vector-driven testbench for the pipelined FP32 units.
module tb_fp_pipe #(
    parameter string UNIT = "add",
    parameter string VECTOR_FILE = "dv/tests/cases/fp/add.hex",
    parameter int unsigned OPERANDS = 2,
    parameter int unsigned LATENCY = 3
);

  localparam int unsigned MAX_VECTORS = 65536;
  localparam int unsigned WORDS = OPERANDS + 1;
  localparam int unsigned MAX_ERRORS = 10;
  localparam int unsigned EN_PERCENT = 70;
  localparam int unsigned VALID_PERCENT = 65;

  typedef struct {
    int unsigned index;
    longint unsigned issue_cycle;
  } flight_t;

  logic clk;
  logic rst_n = 1'b1;
  logic en = 1'b0;
  logic in_valid = 1'b0;
  logic [31:0] operand[3] = '{default: '0};
  logic out_valid;
  logic [31:0] out_result;

  logic [31:0] vectors[1 + MAX_VECTORS * WORDS];
  int unsigned vector_count;
  int unsigned next_index = 0;
  int unsigned checked = 0;
  int unsigned errors = 0;
  longint unsigned cycle = 0;
  longint unsigned en_cycle = 0;
  bit reset_done = 1'b0;
  bit passed = 1'b0;
  flight_t flight[$];

  // DEVICE UNDER TEST
  if (UNIT == "add") begin : g_add
    cnmp_fp32_add dut (
        .clk      (clk),
        .rst_n    (rst_n),
        .en       (en),
        .in_valid (in_valid),
        .in_a     (operand[0]),
        .in_b     (operand[1]),
        .out_valid(out_valid),
        .out_sum  (out_result)
    );
  end else if (UNIT == "mul") begin : g_mul
    cnmp_fp32_mul dut (
        .clk        (clk),
        .rst_n      (rst_n),
        .en         (en),
        .in_valid   (in_valid),
        .in_a       (operand[0]),
        .in_b       (operand[1]),
        .out_valid  (out_valid),
        .out_product(out_result)
    );
  end else if (UNIT == "dequant") begin : g_dequant
    cnmp_fp_dequant dut (
        .clk      (clk),
        .rst_n    (rst_n),
        .en       (en),
        .in_valid (in_valid),
        .in_scale (operand[0]),
        .in_bias  (operand[1]),
        .in_q     (operand[2][7:0]),
        .out_valid(out_valid),
        .out_value(out_result)
    );
  end else begin : g_div_len
    cnmp_fp32_div_len dut (
        .clk      (clk),
        .rst_n    (rst_n),
        .en       (en),
        .in_valid (in_valid),
        .in_sum   (operand[0]),
        .in_len   (operand[1][15:0]),
        .out_valid(out_valid),
        .out_mean (out_result)
    );
  end

  // CLOCK AND WATCHDOG
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Reset starts with a falling edge so the asynchronous clear acts at once.
  initial begin
    #1 rst_n = 1'b0;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > 64'(40 * vector_count + 2000)) begin
      $fatal(1, "watchdog: %0d of %0d vectors checked after %0d cycles", checked, vector_count,
             cycle);
    end
  end

  // VECTORS
  function automatic logic [31:0] word(int unsigned index, int unsigned field);
    return vectors[1+index*WORDS+field];
  endfunction

  initial begin
    string file;

    // A longer vector file can be given with +vectors=<file>
    if (!$value$plusargs("vectors=%s", file)) begin
      file = VECTOR_FILE;
    end
    $readmemh(file, vectors);
    vector_count = vectors[0];
    if (vector_count == 0 || vector_count > MAX_VECTORS) begin
      $fatal(1, "bad vector count %0d in %s", vector_count, file);
    end
  end

  // STIMULUS
  // Inputs change on the falling edge, so the rising edge samples stable values.
  // One reset in the middle of traffic drops what is in flight, which is sent again.
  always @(negedge clk) begin
    if (cycle == 4) begin
      rst_n = 1'b1;
    end
    if (rst_n && !reset_done && next_index >= vector_count / 2 && flight.size() > 1) begin
      reset_done = 1'b1;
      rst_n = 1'b0;
      in_valid = 1'b0;
      next_index = flight[0].index;
      flight.delete();
      repeat (3) @(negedge clk);
      rst_n = 1'b1;
    end
    en = ($urandom_range(99) < EN_PERCENT);
    in_valid = rst_n && (next_index < vector_count) && ($urandom_range(99) < VALID_PERCENT);
    for (int field = 0; field < 3; field++) begin
      operand[field] = (in_valid && field < OPERANDS) ? word(next_index, field) : $urandom;
    end
  end

  // SCOREBOARD
  always @(posedge clk) begin
    if (!rst_n) begin
      if (out_valid) begin
        $fatal(1, "out_valid asserted during reset");
      end
    end else if (en) begin
      if (flight.size() > 0 && en_cycle - flight[0].issue_cycle == 64'(LATENCY) && !out_valid) begin
        $fatal(1, "vector %0d missing after %0d enabled cycles", flight[0].index, LATENCY);
      end
      if (out_valid) begin
        if (flight.size() == 0) begin
          $fatal(1, "out_valid with nothing in flight");
        end
        if (en_cycle - flight[0].issue_cycle != 64'(LATENCY)) begin
          $fatal(1, "vector %0d came out after %0d enabled cycles", flight[0].index,
                 en_cycle - flight[0].issue_cycle);
        end
        if (out_result !== word(flight[0].index, OPERANDS)) begin
          errors++;
          $display("ERROR: vector %0d: inputs %08x %08x %08x, got %08x, expected %08x",
                   flight[0].index, word(flight[0].index, 0), word(flight[0].index, 1),
                   (OPERANDS > 2) ? word(flight[0].index, 2) : 32'h0, out_result, word(
                   flight[0].index, OPERANDS));
          if (errors >= MAX_ERRORS) begin
            $fatal(1, "too many mismatches");
          end
        end
        checked++;
        void'(flight.pop_front());
      end
      if (in_valid) begin
        flight.push_back('{index: next_index, issue_cycle: en_cycle});
        next_index++;
      end
      en_cycle <= en_cycle + 1;
    end
  end

  // END OF TEST
  always @(posedge clk) begin
    if (checked == vector_count && vector_count != 0) begin
      if (errors != 0) begin
        $fatal(1, "%0d of %0d vectors failed", errors, vector_count);
      end
      if (!reset_done) begin
        $fatal(1, "the mid-run reset never happened");
      end
      $display("%s: %0d vectors checked in %0d cycles", UNIT, checked, cycle);
      passed = 1'b1;
      $finish;
    end
  end

  // The pass line comes last, after the simulator's own finish message.
  final begin
    if (passed) begin
      $display("TEST PASSED");
    end
  end

endmodule
