// Random-access harness for one RAM wrapper against a reference array.
module tb_ram_harness #(
    parameter  bit TWO_PORT,
    parameter  int WIDTH,
    parameter  int DEPTH,
    parameter  int CYCLES,
    localparam int AddrWidth = $clog2(DEPTH)
) (
    input  logic clk,
    output int   errors,
    output int   reads,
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

  int error_count = 0;
  int read_count = 0;
  bit finished = 1'b0;

  assign errors = error_count;
  assign reads  = read_count;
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

  // STIMULUS
  // Every word is written first, then reads and writes mix at changing densities,
  // with same-address read and write on the two-port RAM.
  initial begin
    string trace_dir;
    int access_percent = 50;
    int write_percent = 50;
    int seed = 1;
    string kind = TWO_PORT ? "1r1w" : "1rw";
    void'($value$plusargs("seed=%d", seed));
    rng_state = (32'(seed) * 32'h9e37_79b9) ^ 32'(WIDTH * 7919 + DEPTH * 104729 + int'(TWO_PORT));
    if (rng_state == '0) begin
      rng_state = 32'h1;
    end
    if ($value$plusargs("trace_dir=%s", trace_dir)) begin
      trace_file = $fopen($sformatf("%s/%s_%0dx%0d.trace", trace_dir, kind, DEPTH, WIDTH), "w");
    end
    en = 1'b0;
    we = 1'b0;
    re = 1'b0;
    addr = '0;
    raddr = '0;
    waddr = '0;
    wdata = '0;
    for (int word = 0; word < DEPTH; word++) begin
      @(negedge clk);
      en = 1'b1;
      we = 1'b1;
      addr = AddrWidth'(word);
      waddr = AddrWidth'(word);
      wdata = random_word();
    end
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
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
    @(negedge clk);
    en = 1'b0;
    we = 1'b0;
    re = 1'b0;
    @(negedge clk);
    if (trace_file != 0) begin
      $fclose(trace_file);
    end
    finished = 1'b1;
  end

  // CHECK
  always @(posedge clk) begin
    if (!finished) begin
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
          read_count++;
        end
        if (we) begin
          reference[waddr] = wdata;
        end
      end else if (en) begin
        if (we) begin
          reference[addr] = wdata;
        end else begin
          expected  <= reference[addr];
          have_read <= 1'b1;
          read_count++;
        end
      end
    end
  end

endmodule
