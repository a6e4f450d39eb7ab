// DRAM devices of one rank whose every row element reads as a known FP32 value.
module tb_cp_dram
  import cnmp_pkg::*;
#(
    parameter int READ_LATENCY = 14,
    parameter int TABLE_SHIFT  = 20   // table n starts at burst address n << TABLE_SHIFT
) (
    input  logic                                        clk,
    input  logic      [NUM_TABLES-1:0][            4:0] row_bursts_log2,
    input  logic      [ NUM_SUBCH-1:0]                  rank_dram_cmd_valid,
    input  dram_cmd_t [ NUM_SUBCH-1:0]                  rank_dram_cmd,
    output logic      [ NUM_SUBCH-1:0]                  dram_rank_rd_valid,
    output logic      [ NUM_SUBCH-1:0][DRAM_DATA_W-1:0] dram_rank_rd_data
);

  localparam int Slots = 64;

  logic [DRAM_ROW_W-1:0] open_row[NUM_SUBCH][BANKS_PER_SUBCH];
  bit due_valid[NUM_SUBCH][Slots];
  logic [FP32_W-1:0] due_value[NUM_SUBCH][Slots];
  int unsigned cycle;
  int unsigned reads;

  // Element value of a row, shared with the scoreboard.
  function automatic logic [FP32_W-1:0] element_value(input logic [BURST_ADDR_W-1:0] address);
    int unsigned table_id;
    int unsigned local_row;
    table_id  = int'(address >> TABLE_SHIFT);
    local_row = int'(address & ((1 << TABLE_SHIFT) - 1)) >> row_bursts_log2[table_id];
    return tb_cp_pkg::fp32_of(real'((local_row % 7) + 1));
  endfunction

  initial begin
    cycle = 0;
    reads = 0;
    dram_rank_rd_valid = '0;
    dram_rank_rd_data = '0;
    for (int s = 0; s < NUM_SUBCH; s++) begin
      for (int i = 0; i < Slots; i++) begin
        due_valid[s][i] = 0;
      end
    end
  end

  always @(posedge clk) begin
    for (int s = 0; s < NUM_SUBCH; s++) begin
      int unsigned bank;
      logic [BURST_ADDR_W-1:0] address;
      logic [FP32_W-1:0] value;
      logic [DRAM_DATA_W-1:0] data;
      int unsigned next;
      bank = {rank_dram_cmd[s].bg, rank_dram_cmd[s].bank};
      if (rank_dram_cmd_valid[s] && rank_dram_cmd[s].op == DRAM_ACT) begin
        open_row[s][bank] = rank_dram_cmd[s].row;
      end
      if (rank_dram_cmd_valid[s] && rank_dram_cmd[s].op == DRAM_RD) begin
        address = {
          open_row[s][bank], rank_dram_cmd[s].bank, rank_dram_cmd[s].bg, 1'(s), rank_dram_cmd[s].col
        };
        value = element_value(address);
        due_valid[s][(cycle+READ_LATENCY)%Slots] = 1;
        due_value[s][(cycle+READ_LATENCY)%Slots] = value;
        due_valid[s][(cycle+READ_LATENCY+1)%Slots] = 1;
        due_value[s][(cycle+READ_LATENCY+1)%Slots] = value;
        reads++;
      end
      next = (cycle + 1) % Slots;
      for (int b = 0; b < BEATS_PER_CYCLE; b++) begin
        data[BEAT_W*b+:BEAT_W] = {
          1'b0, cnmp_hsiao_pkg::hsiao_check(due_value[s][next]), due_value[s][next]
        };
      end
      dram_rank_rd_valid[s] <= due_valid[s][next];
      dram_rank_rd_data[s]  <= data;
      due_valid[s][next] = 0;
    end
    cycle++;
  end

endmodule
