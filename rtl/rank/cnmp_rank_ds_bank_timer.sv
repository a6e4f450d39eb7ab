// Bank state and DRAM timing counters of one subchannel.
module cnmp_rank_ds_bank_timer
  import cnmp_pkg::*;
#(
    localparam int Banks = BANKS_PER_SUBCH,
    localparam int Groups = 2 ** BG_W,
    localparam int BankIdxW = BG_W + BANK_W,
    localparam int FawActs = 4
) (
    input logic clk,
    input logic rst_n,

    input dram_timing_t regs_timing,

    // ISSUED COMMAND
    input logic                      issue_valid,
    input dram_op_e                  issue_op,
    input logic     [  BankIdxW-1:0] issue_bank,   // {bg, bank}
    input logic     [DRAM_ROW_W-1:0] issue_row,

    // BANK STATE
    output logic [Banks-1:0]                 bank_open,
    output logic [Banks-1:0][DRAM_ROW_W-1:0] bank_row,

    // LEGAL NOW AND LEGAL NEXT CYCLE, ASSUMING NO COMMAND IN BETWEEN
    output logic [Banks-1:0] rd_ok,
    output logic [Banks-1:0] rd_soon,
    output logic [Banks-1:0] act_ok,
    output logic [Banks-1:0] act_soon,
    output logic [Banks-1:0] pre_ok,
    output logic [Banks-1:0] pre_soon,
    output logic             prea_ok
);

  typedef logic [TIMING_W-1:0] count_t;

  function automatic count_t count_down(count_t value);
    return (value == '0) ? '0 : value - count_t'(1);
  endfunction

  function automatic count_t count_max(count_t a, count_t b);
    return (a > b) ? a : b;
  endfunction

  // LOCAL TIMING, LESS ONE
  // A counter loaded with t-1 in the cycle after the command reaches zero exactly t
  // cycles after it.
  count_t load_rcd_q;
  count_t load_rp_q;
  count_t load_ras_q;
  count_t load_rc_q;
  count_t load_ccd_s_q;
  count_t load_ccd_l_q;
  count_t load_rrd_s_q;
  count_t load_rrd_l_q;
  count_t load_faw_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_rcd_q   <= count_down(DEFAULT_TIMING.t_rcd);
      load_rp_q    <= count_down(DEFAULT_TIMING.t_rp);
      load_ras_q   <= count_down(DEFAULT_TIMING.t_ras);
      load_rc_q    <= count_down(DEFAULT_TIMING.t_rc);
      load_ccd_s_q <= count_down(DEFAULT_TIMING.t_ccd_s);
      load_ccd_l_q <= count_down(DEFAULT_TIMING.t_ccd_l);
      load_rrd_s_q <= count_down(DEFAULT_TIMING.t_rrd_s);
      load_rrd_l_q <= count_down(DEFAULT_TIMING.t_rrd_l);
      load_faw_q   <= count_down(DEFAULT_TIMING.t_faw);
    end else begin
      load_rcd_q   <= count_down(regs_timing.t_rcd);
      load_rp_q    <= count_down(regs_timing.t_rp);
      load_ras_q   <= count_down(regs_timing.t_ras);
      load_rc_q    <= count_down(regs_timing.t_rc);
      load_ccd_s_q <= count_down(regs_timing.t_ccd_s);
      load_ccd_l_q <= count_down(regs_timing.t_ccd_l);
      load_rrd_s_q <= count_down(regs_timing.t_rrd_s);
      load_rrd_l_q <= count_down(regs_timing.t_rrd_l);
      load_faw_q   <= count_down(regs_timing.t_faw);
    end
  end

  // COMMAND DECODE
  logic issue_act;
  logic issue_rd;
  logic issue_pre;
  logic issue_prea;
  logic [BG_W-1:0] issue_group;

  assign issue_act = issue_valid && (issue_op == DRAM_ACT);
  assign issue_rd = issue_valid && (issue_op == DRAM_RD);
  assign issue_pre = issue_valid && (issue_op == DRAM_PRE);
  assign issue_prea = issue_valid && (issue_op == DRAM_PREA);
  assign issue_group = issue_bank[BankIdxW-1-:BG_W];

  // PER BANK
  count_t [Banks-1:0] rcd_q;
  count_t [Banks-1:0] ras_q;
  count_t [Banks-1:0] act_q;  // tRC from ACT and tRP from PRE or PREA
  logic [Banks-1:0] open_q;
  logic [Banks-1:0][DRAM_ROW_W-1:0] row_q;

  for (genvar b = 0; b < Banks; b++) begin : g_bank
    logic hit_bank;

    assign hit_bank = issue_bank == BankIdxW'(b);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rcd_q[b]  <= '0;
        ras_q[b]  <= '0;
        act_q[b]  <= '0;
        open_q[b] <= 1'b0;
      end else begin
        if (issue_act && hit_bank) begin
          rcd_q[b]  <= load_rcd_q;
          ras_q[b]  <= load_ras_q;
          act_q[b]  <= count_max(count_down(act_q[b]), load_rc_q);
          open_q[b] <= 1'b1;
        end else begin
          rcd_q[b] <= count_down(rcd_q[b]);
          ras_q[b] <= count_down(ras_q[b]);
          if ((issue_pre && hit_bank) || issue_prea) begin
            act_q[b]  <= count_max(count_down(act_q[b]), load_rp_q);
            open_q[b] <= 1'b0;
          end else begin
            act_q[b] <= count_down(act_q[b]);
          end
        end
      end
    end

    always_ff @(posedge clk) begin
      if (issue_act && hit_bank) row_q[b] <= issue_row;
    end
  end

  // PER BANK GROUP
  count_t [Groups-1:0] ccd_l_q;
  count_t [Groups-1:0] rrd_l_q;

  for (genvar g = 0; g < Groups; g++) begin : g_group
    logic hit_group;

    assign hit_group = issue_group == BG_W'(g);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ccd_l_q[g] <= '0;
        rrd_l_q[g] <= '0;
      end else begin
        ccd_l_q[g] <= (issue_rd && hit_group) ? count_max(
            count_down(ccd_l_q[g]), load_ccd_l_q
        ) : count_down(
            ccd_l_q[g]
        );
        rrd_l_q[g] <= (issue_act && hit_group) ? count_max(
            count_down(rrd_l_q[g]), load_rrd_l_q
        ) : count_down(
            rrd_l_q[g]
        );
      end
    end
  end

  // SUBCHANNEL
  // tFAW keeps one counter per ACT of the last four, and the pointer names the oldest.
  count_t ccd_s_q;
  count_t rrd_s_q;
  count_t [FawActs-1:0] faw_q;
  logic [1:0] faw_ptr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ccd_s_q   <= '0;
      rrd_s_q   <= '0;
      faw_q     <= '0;
      faw_ptr_q <= '0;
    end else begin
      ccd_s_q <= issue_rd ? count_max(count_down(ccd_s_q), load_ccd_s_q) : count_down(ccd_s_q);
      rrd_s_q <= issue_act ? count_max(count_down(rrd_s_q), load_rrd_s_q) : count_down(rrd_s_q);
      for (int k = 0; k < FawActs; k++) begin
        if (issue_act && (faw_ptr_q == 2'(k))) begin
          faw_q[k] <= count_max(count_down(faw_q[k]), load_faw_q);
        end else begin
          faw_q[k] <= count_down(faw_q[k]);
        end
      end
      if (issue_act) faw_ptr_q <= faw_ptr_q + 2'd1;
    end
  end

  // READINESS
  logic ccd_s_ok;
  logic ccd_s_soon;
  logic rrd_s_ok;
  logic rrd_s_soon;
  logic faw_ok;
  logic faw_soon;

  assign ccd_s_ok = ccd_s_q == '0;
  assign ccd_s_soon = ccd_s_q <= count_t'(1);
  assign rrd_s_ok = rrd_s_q == '0;
  assign rrd_s_soon = rrd_s_q <= count_t'(1);
  assign faw_ok = faw_q[faw_ptr_q] == '0;
  assign faw_soon = faw_q[faw_ptr_q] <= count_t'(1);

  for (genvar b = 0; b < Banks; b++) begin : g_ready
    localparam int Group = b >> BANK_W;

    assign rd_ok[b] = (rcd_q[b] == '0) && (ccd_l_q[Group] == '0) && ccd_s_ok;
    assign rd_soon[b] = (rcd_q[b] <= count_t'(1)) && (ccd_l_q[Group] <= count_t'(1)) && ccd_s_soon;
    assign act_ok[b] = (act_q[b] == '0) && (rrd_l_q[Group] == '0) && rrd_s_ok && faw_ok;
    assign act_soon[b] = (act_q[b] <= count_t'(1)) && (rrd_l_q[Group] <= count_t'(1))
        && rrd_s_soon && faw_soon;
    assign pre_ok[b] = ras_q[b] == '0;
    assign pre_soon[b] = ras_q[b] <= count_t'(1);
  end

  assign prea_ok   = &(~open_q | pre_ok);
  assign bank_open = open_q;
  assign bank_row  = row_q;

endmodule
