// Random-traffic harness for one FIFO instance against a reference queue.
module tb_fifo_harness #(
    parameter  bit USE_RAM,
    parameter  int WIDTH,
    parameter  int DEPTH,
    parameter  int CYCLES,
    localparam int CountWidth = $clog2(DEPTH + 1)
) (
    input  logic clk,
    input  logic rst_n,
    output int   errors,
    output int   pops,
    output bit   done
);

  int error_count = 0;
  int pop_count = 0;
  bit finished = 1'b0;

  assign errors = error_count;
  assign pops   = pop_count;
  assign done   = finished;

  logic in_valid;
  logic in_ready;
  logic [WIDTH-1:0] in_data;
  logic out_valid;
  logic out_ready;
  logic [WIDTH-1:0] out_data;
  logic [CountWidth-1:0] out_count;
  logic [WIDTH-1:0] expected[$];

  // DUT
  if (USE_RAM) begin : g_ram
    cnmp_fifo_ram #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_dut (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (in_valid),
        .in_ready (in_ready),
        .in_data  (in_data),
        .out_valid(out_valid),
        .out_ready(out_ready),
        .out_data (out_data),
        .out_count(out_count)
    );
  end else begin : g_flop
    cnmp_fifo_flop #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_dut (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (in_valid),
        .in_ready (in_ready),
        .in_data  (in_data),
        .out_valid(out_valid),
        .out_ready(out_ready),
        .out_data (out_data),
        .out_count(out_count)
    );
  end

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int i = 0; i < WIDTH; i += 32) begin
      word = (word << 32) | WIDTH'($urandom());
    end
    return word;
  endfunction

  // STIMULUS
  // Valid and ready densities change every phase, including long stalls and bursts.
  int valid_percent;
  int ready_percent;

  initial begin
    int densities[8][2] = '{
        '{100, 100},
        '{90, 90},
        '{30, 90},
        '{90, 30},
        '{50, 50},
        '{100, 5},
        '{5, 100},
        '{100, 0}
    };
    in_valid  = 1'b0;
    in_data   = '0;
    out_ready = 1'b0;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      if (cycle % 150 == 0) begin
        int phase;
        phase = $urandom_range(7);
        valid_percent = densities[phase][0];
        ready_percent = densities[phase][1];
      end
      @(negedge clk);
      in_valid  = ($urandom_range(99) < valid_percent);
      in_data   = random_word();
      out_ready = ($urandom_range(99) < ready_percent);
    end
    @(negedge clk);
    finished = 1'b1;
  end

  // CHECK
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected.delete();
    end else begin
      if (int'(out_count) != expected.size()) begin
        $display("ERROR %m: count %0d, expected %0d", out_count, expected.size());
        error_count++;
      end
      if (in_ready != (expected.size() < DEPTH)) begin
        $display("ERROR %m: in_ready %0b with %0d entries", in_ready, expected.size());
        error_count++;
      end
      if (out_valid != (expected.size() > 0)) begin
        $display("ERROR %m: out_valid %0b with %0d entries", out_valid, expected.size());
        error_count++;
      end
      if (out_valid && out_ready) begin
        if (expected.size() == 0 || out_data !== expected[0]) begin
          $display("ERROR %m: popped %h, expected %h", out_data, expected[0]);
          error_count++;
        end
        void'(expected.pop_front());
        pop_count++;
      end
      if (in_valid && in_ready) begin
        expected.push_back(in_data);
      end
    end
  end

endmodule
