// Hsiao (39,32) SEC-DED decoder that corrects one bit and flags two.
module cnmp_hsiao_dec
  import cnmp_hsiao_pkg::*;
#(
    localparam int unsigned HSIAO_CODE_WIDTH = HSIAO_DATA_WIDTH + HSIAO_CHECK_WIDTH
) (
    input  logic [HSIAO_CODE_WIDTH-1:0] in_beat,           // {check, data}
    output logic [HSIAO_DATA_WIDTH-1:0] out_data,
    output logic                        out_corrected,
    output logic                        out_uncorrectable
);

  logic [HSIAO_DATA_WIDTH-1:0] beat_data;
  logic [HSIAO_CHECK_WIDTH-1:0] beat_check;
  logic [HSIAO_CHECK_WIDTH-1:0] syndrome;
  logic [HSIAO_DATA_WIDTH-1:0] flip;
  logic data_error;
  logic check_error;

  assign beat_data  = in_beat[HSIAO_DATA_WIDTH-1:0];
  assign beat_check = in_beat[HSIAO_CODE_WIDTH-1:HSIAO_DATA_WIDTH];
  assign syndrome   = hsiao_check(beat_data) ^ beat_check;

  // SYNDROME MATCH
  always_comb begin
    for (int unsigned bit_index = 0; bit_index < HSIAO_DATA_WIDTH; bit_index++) begin
      flip[bit_index] = syndrome == HSIAO_COLUMNS[bit_index];
    end
  end

  assign data_error = |flip;
  assign check_error = (syndrome != '0) && ((syndrome & (syndrome - 1'b1)) == '0);

  assign out_data = beat_data ^ flip;
  assign out_corrected = data_error | check_error;
  assign out_uncorrectable = (syndrome != '0) & ~out_corrected;

endmodule
