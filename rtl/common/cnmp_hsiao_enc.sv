// Hsiao (39,32) SEC-DED check bit encoder.
module cnmp_hsiao_enc
  import cnmp_hsiao_pkg::*;
(
    input  logic [ HSIAO_DATA_WIDTH-1:0] in_data,
    output logic [HSIAO_CHECK_WIDTH-1:0] out_check
);

  assign out_check = hsiao_check(in_data);

endmodule
