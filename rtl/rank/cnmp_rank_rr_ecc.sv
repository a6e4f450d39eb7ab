// ECC check and burst assembly of one subchannel's read data.
module cnmp_rank_rr_ecc
  import cnmp_pkg::*;
#(
    localparam int EccCountWidth = $clog2(2 * BEATS_PER_CYCLE + 1)
) (
    input logic clk,
    input logic rst_n,

    // RD issue order
    input logic                ds_rr_rd_valid,
    input logic [RB_IDX_W-1:0] ds_rr_rd_idx,

    // DRAM read data
    input logic                   dram_rr_rd_valid,
    input logic [DRAM_DATA_W-1:0] dram_rr_rd_data,

    // Assembled burst, held until the write port takes it
    output logic                     ecc_wr_valid,
    output logic [     RB_IDX_W-1:0] ecc_wr_idx,
    output logic [    PAYLOAD_W-1:0] ecc_wr_data,
    output logic [EccCountWidth-1:0] ecc_wr_corr_count,
    output logic                     ecc_wr_uncorr,
    input  logic                     wr_ecc_taken
);

  localparam int HalfWidth = BEAT_DATA_W * BEATS_PER_CYCLE;
  localparam int IssueDepth = 24;  // RL_MAX / 2 bursts in flight plus pipeline

  // INPUT REGISTER
  localparam int CodeWidth = BEAT_W - 1;  // bit 39 of a beat is ignored

  logic rd_valid_d0_q;
  logic [BEATS_PER_CYCLE-1:0][CodeWidth-1:0] rd_code_d0_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid_d0_q <= 1'b0;
    end else begin
      rd_valid_d0_q <= dram_rr_rd_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (dram_rr_rd_valid) begin
      for (int beat = 0; beat < BEATS_PER_CYCLE; beat++) begin
        rd_code_d0_q[beat] <= dram_rr_rd_data[BEAT_W*beat+:CodeWidth];
      end
    end
  end

  // DECODE
  logic [BEATS_PER_CYCLE-1:0][BEAT_DATA_W-1:0] beat_data_d0;
  logic [BEATS_PER_CYCLE-1:0] beat_corr_d0;
  logic [BEATS_PER_CYCLE-1:0] beat_uncorr_d0;

  for (genvar beat = 0; beat < BEATS_PER_CYCLE; beat++) begin : g_dec
    cnmp_hsiao_dec u_dec (
        .in_beat          (rd_code_d0_q[beat]),
        .out_data         (beat_data_d0[beat]),
        .out_corrected    (beat_corr_d0[beat]),
        .out_uncorrectable(beat_uncorr_d0[beat])
    );
  end

  logic half_valid_d1_q;
  logic [HalfWidth-1:0] half_data_d1_q;
  logic [BEATS_PER_CYCLE-1:0] half_corr_d1_q;
  logic [BEATS_PER_CYCLE-1:0] half_uncorr_d1_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      half_valid_d1_q <= 1'b0;
    end else begin
      half_valid_d1_q <= rd_valid_d0_q;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_valid_d0_q) begin
      half_data_d1_q   <= beat_data_d0;
      half_corr_d1_q   <= beat_corr_d0;
      half_uncorr_d1_q <= beat_uncorr_d0;
    end
  end

  // HALF ASSEMBLY
  logic second_half_q;
  logic burst_done_d1;
  logic [HalfWidth-1:0] first_data_q;
  logic [BEATS_PER_CYCLE-1:0] first_corr_q;
  logic [BEATS_PER_CYCLE-1:0] first_uncorr_q;

  logic issue_out_valid;
  logic half_take_d1;

  // The devices are not reset with the rank, so data of reads issued before a rank reset can
  // still arrive. A half with no issued entry behind it is dropped, so that later bursts keep
  // their own halves paired.
  assign half_take_d1  = half_valid_d1_q && issue_out_valid;
  assign burst_done_d1 = half_take_d1 && second_half_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      second_half_q <= 1'b0;
    end else if (half_take_d1) begin
      second_half_q <= !second_half_q;
    end
  end

  always_ff @(posedge clk) begin
    if (half_take_d1 && !second_half_q) begin
      first_data_q   <= half_data_d1_q;
      first_corr_q   <= half_corr_d1_q;
      first_uncorr_q <= half_uncorr_d1_q;
    end
  end

  // ISSUED ENTRIES
  logic [RB_IDX_W-1:0] issue_out_idx;
  // Room is guaranteed by the RD spacing and is checked by the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  logic issue_in_ready;
  logic [$clog2(IssueDepth+1)-1:0] issue_count;
  /* verilator lint_on UNUSEDSIGNAL */

  cnmp_fifo_flop #(
      .WIDTH(RB_IDX_W),
      .DEPTH(IssueDepth)
  ) u_issue_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ds_rr_rd_valid),
      .in_ready (issue_in_ready),
      .in_data  (ds_rr_rd_idx),
      .out_valid(issue_out_valid),
      .out_ready(burst_done_d1),
      .out_data (issue_out_idx),
      .out_count(issue_count)
  );

  // BURST REGISTER
  logic burst_valid_q;
  logic [EccCountWidth-1:0] burst_corr_count;

  always_comb begin
    burst_corr_count = '0;
    for (int beat = 0; beat < BEATS_PER_CYCLE; beat++) begin
      burst_corr_count += EccCountWidth'(first_corr_q[beat]);
      burst_corr_count += EccCountWidth'(half_corr_d1_q[beat]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_valid_q <= 1'b0;
    end else if (burst_done_d1 || wr_ecc_taken) begin
      burst_valid_q <= burst_done_d1;
    end
  end

  always_ff @(posedge clk) begin
    if (burst_done_d1) begin
      ecc_wr_idx <= issue_out_idx;
      ecc_wr_data <= {half_data_d1_q, first_data_q};
      ecc_wr_corr_count <= burst_corr_count;
      ecc_wr_uncorr <= (|first_uncorr_q) || (|half_uncorr_d1_q);
    end
  end

  assign ecc_wr_valid = burst_valid_q;

endmodule
