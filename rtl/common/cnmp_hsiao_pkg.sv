// Hsiao (39,32) SEC-DED code shared by the encoder and the decoder.
package cnmp_hsiao_pkg;

  localparam int unsigned HSIAO_DATA_WIDTH = 32;
  localparam int unsigned HSIAO_CHECK_WIDTH = 7;

  // Entry j lists the check bits fed by data bit j, data 31 first
  localparam logic [HSIAO_DATA_WIDTH-1:0][HSIAO_CHECK_WIDTH-1:0] HSIAO_COLUMNS = {
    7'b1101000,
    7'b1011000,
    7'b0111000,
    7'b1100100,
    7'b1010100,
    7'b0110100,
    7'b0101100,
    7'b0011100,
    7'b1100010,
    7'b1010010,
    7'b0110010,
    7'b1001010,
    7'b0101010,
    7'b0011010,
    7'b1000110,
    7'b0100110,
    7'b0010110,
    7'b0001110,
    7'b1100001,
    7'b1010001,
    7'b0110001,
    7'b1001001,
    7'b0101001,
    7'b0011001,
    7'b1000101,
    7'b0100101,
    7'b0010101,
    7'b0001101,
    7'b1000011,
    7'b0010011,
    7'b0001011,
    7'b0000111
  };

  function automatic logic [HSIAO_CHECK_WIDTH-1:0] hsiao_check(
      input logic [HSIAO_DATA_WIDTH-1:0] data);
    logic [HSIAO_CHECK_WIDTH-1:0] check;
    check = '0;
    for (int unsigned bit_index = 0; bit_index < HSIAO_DATA_WIDTH; bit_index++) begin
      if (data[bit_index]) begin
        check = check ^ HSIAO_COLUMNS[bit_index];
      end
    end
    return check;
  endfunction

endpackage
