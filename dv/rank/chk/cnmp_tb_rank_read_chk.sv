module cnmp_tb_rank_read_chk
  import cnmp_pkg::*;
  import cnmp_tb_pkg::*;
  import cnmp_tb_rank_pkg::*;
(
    input logic clk,
    input logic [NUM_SUBCH-1:0] rank_dram_cmd_valid,
    input dram_cmd_t [NUM_SUBCH-1:0] rank_dram_cmd
);

  logic [DRAM_ROW_W-1:0] open_row[NUM_SUBCH][BANKS_PER_SUBCH];

  // Every RD must be explained by a row of a live or aborted bag, within its table.
  always @(posedge clk) begin
    for (int s = 0; s < NUM_SUBCH; s++)
      if (rank_dram_cmd_valid[s]) begin
        int unsigned bank;
        bank = 32'({rank_dram_cmd[s].bg, rank_dram_cmd[s].bank});
        if (rank_dram_cmd[s].op == DRAM_ACT) open_row[s][bank] = rank_dram_cmd[s].row;
        if (rank_dram_cmd[s].op == DRAM_RD) begin
          string msg;
          msg = note_read(burst_address_of(model.col_bits, s[0], rank_dram_cmd[s].bg, rank_dram_cmd[s].bank,
                                           open_row[s][bank], rank_dram_cmd[s].col));
          a_read_explained :
          assert (msg == "")
          else tb_fail($sformatf("subchannel %0d: %s", s, msg));
        end
      end
  end

endmodule
