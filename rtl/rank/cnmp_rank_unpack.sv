// Floating-point burst unpack into 32 FP32 lanes.
module cnmp_rank_unpack
  import cnmp_pkg::*;
  import cnmp_rank_rd_pkg::*;
(
    input  logic [PAYLOAD_W-1:0]             in_raw,
    input  fmt_e                             in_fmt,
    input  logic                             in_swap,   // element halves in opposite lanes
    output logic [    LANES-1:0][FP32_W-1:0] out_lanes
);

  localparam int ElementIdxWidth = $clog2(LANES);

  logic [LANES-1:0][15:0] half_element;
  logic [LANES-1:0][FP32_W-1:0] from_fp16;
  logic [LANES-1:0][FP32_W-1:0] from_bf16;
  logic [LANES-1:0][FP32_W-1:0] from_fp32;

  // Lane l holds element l of the pass, or element l^16 when swapped. An FP32 burst fills
  // one half of the lanes with its 16 elements.
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    logic [ElementIdxWidth-1:0] element;

    assign element = ElementIdxWidth'(lane) ^ {in_swap, 4'h0};
    assign half_element[lane] = in_raw[16*element+:16];
    assign from_fp32[lane] = in_raw[FP32_W*(lane%HALF_LANES)+:FP32_W];

    cnmp_fp16_to_fp32 u_fp16 (
        .in_value (half_element[lane]),
        .out_value(from_fp16[lane])
    );

    cnmp_bf16_to_fp32 u_bf16 (
        .in_value (half_element[lane]),
        .out_value(from_bf16[lane])
    );

    always_comb begin
      case (in_fmt)
        FMT_FP16: out_lanes[lane] = from_fp16[lane];
        FMT_BF16: out_lanes[lane] = from_bf16[lane];
        default:  out_lanes[lane] = from_fp32[lane];
      endcase
    end
  end

endmodule
