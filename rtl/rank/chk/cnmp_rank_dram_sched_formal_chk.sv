// Row-hit cap of the DRAM scheduler, as proved in its formal harness.
module cnmp_rank_dram_sched_formal_chk
  import cnmp_pkg::*;
#(
    localparam int Banks = BANKS_PER_SUBCH,
    localparam int BankIdxW = BG_W + BANK_W
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic      [RQ_ENTRIES-1:0]            insert,
    // Only the bank and row of a request and of a command are used.
    /* verilator lint_off UNUSEDSIGNAL */
    input rq_req_t                               ag_ds_req,
    input logic                                  rank_dram_cmd_valid,
    input dram_cmd_t                             rank_dram_cmd,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic      [RQ_ENTRIES-1:0]            rd_cand_sel_q,
    input logic      [RQ_ENTRIES-1:0]            entry_valid_q
);

  localparam int HitCap = 4;
  localparam int SeqWidth = 16;
  localparam int PassedWidth = 4;

  logic cmd_rd;
  logic cmd_act;
  logic cmd_pre;
  logic cmd_prea;
  logic [BankIdxW-1:0] cmd_bank;

  assign cmd_rd = rank_dram_cmd_valid && (rank_dram_cmd.op == DRAM_RD);
  assign cmd_act = rank_dram_cmd_valid && (rank_dram_cmd.op == DRAM_ACT);
  assign cmd_pre = rank_dram_cmd_valid && (rank_dram_cmd.op == DRAM_PRE);
  assign cmd_prea = rank_dram_cmd_valid && (rank_dram_cmd.op == DRAM_PREA);
  assign cmd_bank = {rank_dram_cmd.bg, rank_dram_cmd.bank};

  // REFERENCE QUEUE
  // Each entry keeps its bank, row and arrival number from the insert. A read passes a miss
  // when an older entry of its bank waits for another row, and at most four reads may pass
  // between two row changes of the bank. Arrival numbers are compared as a signed
  // difference, so their wrap does no harm.
  logic [RQ_ENTRIES-1:0][BankIdxW-1:0] bank_q;
  logic [RQ_ENTRIES-1:0][DRAM_ROW_W-1:0] row_q;
  logic [RQ_ENTRIES-1:0][SeqWidth-1:0] seq_q;
  logic [SeqWidth-1:0] arrival_q;
  logic [Banks-1:0][PassedWidth-1:0] passed_q;
  logic [SeqWidth-1:0] rd_seq;
  logic passes_miss;

  always_comb begin
    rd_seq = '0;
    for (int i = 0; i < RQ_ENTRIES; i++) begin
      if (rd_cand_sel_q[i]) begin
        rd_seq = seq_q[i];
      end
    end
    passes_miss = 1'b0;
    for (int j = 0; j < RQ_ENTRIES; j++) begin
      if (cmd_rd && entry_valid_q[j] && !rd_cand_sel_q[j] && (bank_q[j] == cmd_bank) &&
          (row_q[j] != rank_dram_cmd.row) && ($signed(seq_q[j] - rd_seq) < 0)) begin
        passes_miss = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_q <= '0;
      row_q <= '0;
      seq_q <= '0;
      arrival_q <= '0;
      passed_q <= '0;
    end else begin
      if (|insert) begin
        arrival_q <= arrival_q + 1'b1;
      end
      for (int i = 0; i < RQ_ENTRIES; i++) begin
        if (insert[i]) begin
          bank_q[i] <= {ag_ds_req.bg, ag_ds_req.bank};
          row_q[i] <= ag_ds_req.row;
          seq_q[i] <= arrival_q;
        end
      end
      for (int b = 0; b < Banks; b++) begin
        if (cmd_prea || ((cmd_act || cmd_pre) && (cmd_bank == BankIdxW'(b)))) begin
          passed_q[b] <= '0;
        end else if (passes_miss && (cmd_bank == BankIdxW'(b)) && (passed_q[b] != '1)) begin
          passed_q[b] <= passed_q[b] + 1'b1;
        end
      end
    end
  end

  for (genvar b = 0; b < Banks; b++) begin : g_bank
    a_row_hit_cap :
    assert property (@(posedge clk) disable iff (!rst_n) passed_q[b] <= PassedWidth'(HitCap));
  end

endmodule
