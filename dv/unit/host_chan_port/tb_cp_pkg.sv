// Helpers shared by the channel port testbench modules.
package tb_cp_pkg;

  // FP32 encoding of a value that FP32 holds exactly, taken from its binary64 encoding.
  function automatic logic [31:0] fp32_of(real value);
    logic [63:0] bits;
    bits = $realtobits(value);
    if (value == 0.0) begin
      return {bits[63], 31'b0};
    end
    return {bits[63], 8'(int'(bits[62:52]) - 1023 + 127), bits[51:29]};
  endfunction

endpackage
