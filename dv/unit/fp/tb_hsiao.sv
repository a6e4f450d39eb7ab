// Exhaustive single and double error test of the Hsiao encoder and decoder.
module tb_hsiao;

  localparam int unsigned DATA_WIDTH = 32;
  localparam int unsigned CHECK_WIDTH = 7;
  localparam int unsigned CODE_WIDTH = DATA_WIDTH + CHECK_WIDTH;
  localparam int unsigned MAX_VECTORS = 1024;
  localparam int unsigned WORDS = 2;
  localparam int unsigned MAX_ERRORS = 10;
  localparam string VECTOR_FILE = "dv/tests/cases/fp/hsiao.hex";

  logic clk;
  logic [DATA_WIDTH-1:0] enc_data;
  logic [CHECK_WIDTH-1:0] enc_check;
  logic [CODE_WIDTH-1:0] dec_beat;
  logic [DATA_WIDTH-1:0] dec_data;
  logic dec_corrected;
  logic dec_uncorrectable;

  logic [31:0] vectors[1 + MAX_VECTORS * WORDS];
  int unsigned vector_count;
  int unsigned errors = 0;
  longint unsigned cycle = 0;
  longint unsigned checks = 0;

  cnmp_hsiao_enc enc (
      .in_data  (enc_data),
      .out_check(enc_check)
  );

  cnmp_hsiao_dec dec (
      .in_beat          (dec_beat),
      .out_data         (dec_data),
      .out_corrected    (dec_corrected),
      .out_uncorrectable(dec_uncorrectable)
  );

  // CLOCK AND WATCHDOG
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > 64'(800 * MAX_VECTORS)) begin
      $fatal(1, "watchdog after %0d cycles", cycle);
    end
  end

  // CHECKS
  task automatic expect_decode(input logic [CODE_WIDTH-1:0] beat, input logic [DATA_WIDTH-1:0] data,
                               input bit corrected, input bit uncorrectable, input string what);
    dec_beat = beat;
    @(posedge clk);
    checks++;
    if (dec_corrected !== corrected || dec_uncorrectable !== uncorrectable ||
        (!uncorrectable && dec_data !== data)) begin
      errors++;
      $display(
          "ERROR: %s, beat %010x: data %08x corrected %0b uncorrectable %0b, expected %08x %0b %0b",
          what, beat, dec_data, dec_corrected, dec_uncorrectable, data, corrected, uncorrectable);
      if (errors >= MAX_ERRORS) begin
        $fatal(1, "too many mismatches");
      end
    end
  endtask

  initial begin
    logic [ DATA_WIDTH-1:0] data;
    logic [CHECK_WIDTH-1:0] check;
    logic [ CODE_WIDTH-1:0] beat;

    $readmemh(VECTOR_FILE, vectors);
    vector_count = vectors[0];
    if (vector_count == 0 || vector_count > MAX_VECTORS) begin
      $fatal(1, "bad vector count %0d in %s", vector_count, VECTOR_FILE);
    end

    for (int unsigned index = 0; index < vector_count; index++) begin
      data = vectors[1+index*WORDS];
      check = vectors[2+index*WORDS][CHECK_WIDTH-1:0];
      beat = {check, data};

      // Encoder against the independent encoder
      enc_data = data;
      @(posedge clk);
      if (enc_check !== check) begin
        errors++;
        $display("ERROR: data %08x: check %02x, expected %02x", data, enc_check, check);
      end

      expect_decode(beat, data, 1'b0, 1'b0, "no error");

      for (int unsigned first = 0; first < CODE_WIDTH; first++) begin
        expect_decode(beat ^ (CODE_WIDTH'(1) << first), data, 1'b1, 1'b0, $sformatf(
                      "single error at %0d", first));
      end

      for (int unsigned first = 0; first < CODE_WIDTH; first++) begin
        for (int unsigned second = first + 1; second < CODE_WIDTH; second++) begin
          expect_decode(beat ^ (CODE_WIDTH'(1) << first) ^ (CODE_WIDTH'(1) << second), data, 1'b0,
                        1'b1, $sformatf("double error at %0d and %0d", first, second));
        end
      end
    end

    if (errors != 0) begin
      $fatal(1, "%0d mismatches", errors);
    end
    $display("hsiao: %0d words, %0d decodes checked", vector_count, checks);
    $finish;
  end

  // The pass line comes last, after the simulator's own finish message.
  final begin
    if (errors == 0 && checks == longint'(vector_count) * 781) begin
      $display("TEST PASSED");
    end
  end

endmodule
