// Priority encoder unit test, exhaustive for small widths and random for wide ones.
module tb_prio_enc;

  int errors = 0;
  int checks = 0;

  for (genvar size = 1; size <= 64; size++) begin : g_size
    if (size <= 13 || size == 16 || size == 24 || size == 32 || size == 33 || size == 48
        || size == 64) begin : g_dut
      localparam int IdxWidth = (size > 1) ? $clog2(size) : 1;

      logic [size-1:0] req;
      logic [IdxWidth-1:0] idx;
      logic valid;

      cnmp_prio_enc #(
          .N(size)
      ) u_dut (
          .in_req   (req),
          .out_idx  (idx),
          .out_valid(valid)
      );

      function automatic int lowest(logic [size-1:0] value);
        for (int i = 0; i < size; i++) begin
          if (value[i]) begin
            return i;
          end
        end
        return -1;
      endfunction

      task automatic check_one(logic [size-1:0] value);
        int expected;
        req = value;
        #1;
        expected = lowest(value);
        checks++;
        if (valid != (expected >= 0) || (valid && int'(idx) != expected)) begin
          $display("ERROR N=%0d req %b: idx %0d valid %0b, expected %0d", size, value, idx, valid,
                   expected);
          errors++;
        end
      endtask

      initial begin
        #(size * 100000);
        if (size <= 13) begin
          for (longint value = 0; value < (longint'(1) << size); value++) begin
            check_one(size'(value));
          end
        end else begin
          for (int trial = 0; trial < 4000; trial++) begin
            logic [size-1:0] value;
            value = {$urandom(), $urandom()};
            // Sparse values reach the high indices.
            for (int shift = $urandom_range(size - 1); shift > 0; shift--) begin
              value = value & (value << 1);
            end
            check_one(value);
          end
        end
      end
    end
  end

  initial begin
    #(65 * 100000);
    $display("%0d checks, %0d errors", checks, errors);
    if (errors != 0 || checks == 0) begin
      $fatal(1, "TEST FAILED: %0d errors", errors);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
