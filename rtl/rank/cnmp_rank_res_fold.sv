// Fold of the four accumulator copies into one chunk, on 16 FP32 lanes.
module cnmp_rank_res_fold
  import cnmp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // ACCUMULATOR WORD
    input logic                                  acc_valid,
    input logic [ACC_COPIES-1:0][ACC_WORD_W-1:0] acc_data,

    // CHUNK TO FOLD, aligned with the accumulator data of its own read
    input logic                  in_valid,
    input logic                  in_hit,     // take the word from staging
    input logic                  in_half,    // odd chunk of the word
    input logic [ACC_COPIES-1:0] in_copies,  // copies that enter the fold
    input logic [    COPY_W-1:0] in_rotate,  // bank that holds copy 0
    input logic                  in_zero,    // no copy, the chunk reads as +0.0

    output logic                              out_valid,
    output logic [CHUNK_FP32-1:0][FP32_W-1:0] out_sum
);

  localparam int PairA = 0;
  localparam int PairB = 1;
  localparam logic [FP32_W-1:0] PosZero = 32'h0000_0000;
  localparam logic [FP32_W-1:0] NegZero = 32'h8000_0000;

  logic [ACC_COPIES-1:0][ACC_WORD_W-1:0] staging_q;
  logic [ACC_COPIES-1:0][1:0][CHUNK_FP32-1:0][FP32_W-1:0] bank_word_s5;  // bank, half, lane
  logic [ACC_COPIES-1:0][1:0][CHUNK_FP32-1:0][FP32_W-1:0] copy_word_s5;  // copy, half, lane
  logic [ACC_COPIES-1:0][CHUNK_FP32-1:0][FP32_W-1:0] operand_s5;
  logic [ACC_COPIES-1:0][CHUNK_FP32-1:0][FP32_W-1:0] operand_s6_q;
  logic valid_s6_q;

  logic [1:0][CHUNK_FP32-1:0] pair_valid;
  logic [1:0][CHUNK_FP32-1:0][FP32_W-1:0] pair_sum;
  logic [CHUNK_FP32-1:0] fold_valid;

  // STAGING
  // The staging word is loaded by every accumulator read, so a hit always finds the word of the
  // latest read issued before it.
  always_ff @(posedge clk) begin
    if (acc_valid) begin
      staging_q <= acc_data;
    end
  end

  // OPERAND SELECT
  // The word arrives in bank order, and copy c is taken from bank (c + in_rotate) mod 4. A
  // skipped copy enters as -0.0, which leaves every other operand unchanged under round to
  // nearest even, so one adder tree serves every set of touched copies. With no copy at all the
  // operands are +0.0 so that the chunk reads as +0.0.
  always_comb begin
    for (int c = 0; c < ACC_COPIES; c++) begin
      bank_word_s5[c] = in_hit ? staging_q[c] : acc_data[c];
    end
    for (int c = 0; c < ACC_COPIES; c++) begin
      copy_word_s5[c] = bank_word_s5[COPY_W'(c)+in_rotate];
      for (int l = 0; l < CHUNK_FP32; l++) begin
        if (in_copies[c]) begin
          operand_s5[c][l] = copy_word_s5[c][in_half][l];
        end else begin
          operand_s5[c][l] = in_zero ? PosZero : NegZero;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s6_q <= 1'b0;
    end else begin
      valid_s6_q <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      operand_s6_q <= operand_s5;
    end
  end

  // ADDER TREE
  for (genvar l = 0; l < CHUNK_FP32; l++) begin : g_lane
    cnmp_fp32_add u_add_pair_a (
        .clk      (clk),
        .rst_n    (rst_n),
        .en       (1'b1),
        .in_valid (valid_s6_q),
        .in_a     (operand_s6_q[0][l]),
        .in_b     (operand_s6_q[1][l]),
        .out_valid(pair_valid[PairA][l]),
        .out_sum  (pair_sum[PairA][l])
    );

    cnmp_fp32_add u_add_pair_b (
        .clk      (clk),
        .rst_n    (rst_n),
        .en       (1'b1),
        .in_valid (valid_s6_q),
        .in_a     (operand_s6_q[2][l]),
        .in_b     (operand_s6_q[3][l]),
        .out_valid(pair_valid[PairB][l]),
        .out_sum  (pair_sum[PairB][l])
    );

    cnmp_fp32_add u_add_fold (
        .clk      (clk),
        .rst_n    (rst_n),
        .en       (1'b1),
        .in_valid (pair_valid[PairA][l] && pair_valid[PairB][l]),
        .in_a     (pair_sum[PairA][l]),
        .in_b     (pair_sum[PairB][l]),
        .out_valid(fold_valid[l]),
        .out_sum  (out_sum[l])
    );
  end

  assign out_valid = &fold_valid;

endmodule
