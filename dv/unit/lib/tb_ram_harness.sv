// Random-access harness for one RAM wrapper against a reference array.
module tb_ram_harness #(
    parameter  bit TWO_PORT,
    parameter  int WIDTH,
    parameter  int DEPTH,
    parameter  int PASSES,
    parameter  int RANDOM_CYCLES,
    localparam int AddrWidth     = $clog2(DEPTH)
) (
    input  logic clk,
    output int   errors,
    output int   cycles,
    output bit   done
);

  logic en;
  logic we;
  logic [AddrWidth-1:0] addr;
  logic re;
  logic [AddrWidth-1:0] raddr;
  logic [AddrWidth-1:0] waddr;
  logic [WIDTH-1:0] wdata;
  logic [WIDTH-1:0] rdata;

  logic [WIDTH-1:0] reference[DEPTH];
  logic [WIDTH-1:0] expected;
  bit have_read = 1'b0;
  int trace_file = 0;
  string kind = TWO_PORT ? "1r1w" : "1rw";

  int row_reads[DEPTH];
  int row_writes[DEPTH];
  int row_same_address[DEPTH];  // two-port read and write of the row in one cycle
  int read_count = 0;
  int write_count = 0;
  int same_address_count = 0;
  int cycle_count = 0;
  int error_count = 0;
  bit stimulus_done = 1'b0;
  bit finished = 1'b0;

  assign errors = error_count;
  assign cycles = cycle_count;
  assign done   = finished;

  // DUT
  if (TWO_PORT) begin : g_1r1w
    cnmp_ram_1r1w #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_dut (
        .clk      (clk),
        .in_re    (re),
        .in_raddr (raddr),
        .out_rdata(rdata),
        .in_we    (we),
        .in_waddr (waddr),
        .in_wdata (wdata)
    );
  end else begin : g_1rw
    cnmp_ram_1rw #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_dut (
        .clk      (clk),
        .in_en    (en),
        .in_we    (we),
        .in_addr  (addr),
        .in_wdata (wdata),
        .out_rdata(rdata)
    );
  end

  // The stimulus draws from its own xorshift generator, so both RAM builds see the same
  // sequence whatever else consumes $urandom.
  logic [31:0] rng_state;

  function automatic logic [31:0] next_random();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic int random_range(int low, int high);
    return low + int'(next_random() % 32'(high - low + 1));
  endfunction

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word = '0;
    for (int i = 0; i < WIDTH; i += 32) begin
      word = (word << 32) | WIDTH'(next_random());
    end
    return word;
  endfunction

  function automatic logic [AddrWidth-1:0] random_addr();
    return AddrWidth'(random_range(0, DEPTH - 1));
  endfunction

  // PORT DRIVERS
  task automatic idle();
    en = 1'b0;
    we = 1'b0;
    re = 1'b0;
  endtask

  task automatic write_row(int row);
    en = 1'b1;
    we = 1'b1;
    addr = AddrWidth'(row);
    waddr = AddrWidth'(row);
    wdata = random_word();
  endtask

  task automatic read_row(int row);
    if (TWO_PORT) begin
      re = 1'b1;
      raddr = AddrWidth'(row);
    end else begin
      en   = 1'b1;
      we   = 1'b0;
      addr = AddrWidth'(row);
    end
  endtask

  // STIMULUS
  initial begin
    string trace_dir;
    int access_percent = 50;
    int write_percent = 50;
    int seed = 1;
    void'($value$plusargs("seed=%d", seed));
    rng_state = (32'(seed) * 32'h9e37_79b9) ^ 32'(WIDTH * 7919 + DEPTH * 104729 + int'(TWO_PORT));
    if (rng_state == '0) begin
      rng_state = 32'h1;
    end
    if ($value$plusargs("trace_dir=%s", trace_dir)) begin
      trace_file = $fopen($sformatf("%s/%s_%0dx%0d.trace", trace_dir, kind, DEPTH, WIDTH), "w");
    end
    idle();
    addr  = '0;
    raddr = '0;
    waddr = '0;
    wdata = '0;

    // Fill
    for (int row = 0; row < DEPTH; row++) begin
      @(negedge clk);
      idle();
      write_row(row);
    end

    // Sweeps
    // The two-port RAM reads each row in the cycle it is written on even passes, which must
    // return the old word, and the row written one cycle earlier on odd passes.
    for (int pass = 0; pass < PASSES; pass++) begin
      for (int step = 0; step < DEPTH; step++) begin
        int row;
        row = (pass % 2 == 0) ? step : DEPTH - 1 - step;
        @(negedge clk);
        idle();
        write_row(row);
        if (TWO_PORT) begin
          read_row((pass % 2 == 0 || step == 0) ? row : row + 1);
        end else begin
          @(negedge clk);
          idle();
          read_row(row);
        end
      end
    end

    // Random traffic
    // Densities change every 300 cycles, and one write in four goes to the read address.
    for (int cycle = 0; cycle < RANDOM_CYCLES; cycle++) begin
      if (cycle % 300 == 0) begin
        access_percent = random_range(5, 100);
        write_percent  = random_range(0, 100);
      end
      @(negedge clk);
      en = (random_range(0, 99) < access_percent);
      we = (random_range(0, 99) < write_percent);
      re = (random_range(0, 99) < access_percent);
      addr = random_addr();
      raddr = random_addr();
      waddr = (random_range(0, 3) == 0) ? raddr : random_addr();
      wdata = random_word();
    end

    // Read back
    for (int row = 0; row < DEPTH; row++) begin
      @(negedge clk);
      idle();
      read_row(row);
    end

    @(negedge clk);
    idle();
    @(negedge clk);
    stimulus_done = 1'b1;
  end

  // CHECK
  always @(posedge clk) begin
    if (!stimulus_done) begin
      cycle_count++;
      if (have_read) begin
        if (rdata !== expected) begin
          $display("ERROR %m: read data %h, expected %h", rdata, expected);
          error_count++;
        end
        if (trace_file != 0) begin
          $fdisplay(trace_file, "%h", rdata);
        end
      end
      if (TWO_PORT) begin
        if (re) begin
          expected  <= reference[raddr];
          have_read <= 1'b1;
          row_reads[raddr]++;
          read_count++;
        end
        if (we) begin
          reference[waddr] = wdata;
          row_writes[waddr]++;
          write_count++;
        end
        if (re && we && raddr == waddr) begin
          row_same_address[raddr]++;
          same_address_count++;
        end
      end else if (en) begin
        if (we) begin
          reference[addr] = wdata;
          row_writes[addr]++;
          write_count++;
        end else begin
          expected  <= reference[addr];
          have_read <= 1'b1;
          row_reads[addr]++;
          read_count++;
        end
      end
    end
  end

  // SUMMARY
  // Every row must have been written and read at least PASSES times, and on the two-port
  // RAM read in the cycle it was written at least PASSES / 2 times.
  always @(posedge clk) begin
    if (stimulus_done && !finished) begin
      int fewest_reads;
      int fewest_writes;
      int fewest_same_address;
      fewest_reads = row_reads[0];
      fewest_writes = row_writes[0];
      fewest_same_address = row_same_address[0];
      for (int row = 1; row < DEPTH; row++) begin
        fewest_reads = (row_reads[row] < fewest_reads) ? row_reads[row] : fewest_reads;
        fewest_writes = (row_writes[row] < fewest_writes) ? row_writes[row] : fewest_writes;
        fewest_same_address = (row_same_address[row] < fewest_same_address) ?
            row_same_address[row] : fewest_same_address;
      end
      if (trace_file != 0) begin
        $fclose(trace_file);
      end
      $display("%s %0d x %0d: %0d cycles, %0d reads, %0d writes, %0d same-address", kind, DEPTH,
               WIDTH, cycle_count, read_count, write_count, same_address_count);
      $display("%s %0d x %0d: fewest per row %0d reads, %0d writes, %0d same-address", kind, DEPTH,
               WIDTH, fewest_reads, fewest_writes, fewest_same_address);
      if (fewest_reads < PASSES || fewest_writes < PASSES) begin
        $display("ERROR %m: a row was accessed fewer than %0d times", PASSES);
        error_count++;
      end
      if (TWO_PORT && fewest_same_address < PASSES / 2) begin
        $display("ERROR %m: a row was read in its write cycle fewer than %0d times", PASSES / 2);
        error_count++;
      end
      $display("%s %0d x %0d: %0d errors", kind, DEPTH, WIDTH, error_count);
      finished = 1'b1;
    end
  end

endmodule
