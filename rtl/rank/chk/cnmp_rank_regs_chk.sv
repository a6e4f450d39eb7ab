// Access, read-back and counter checks of the rank register block.
module cnmp_rank_regs_chk
  import cnmp_pkg::*;
#(
    localparam int EccCountWidth = 5,
    localparam int ErrKinds = 4,
    localparam int ErrCountWidth = 32,
    localparam int RdSeqWidth = 8
) (
    input logic clk,
    input logic rst_n,

    input logic                  mbx_regs_wr_valid,
    input logic                  mbx_regs_rd_valid,
    input logic [REG_ADDR_W-1:0] mbx_regs_addr,

    input logic                     rr_regs_ecc_corr_valid,
    input logic                     rr_regs_ecc_uncorr_valid,
    input logic                     ag_regs_bounds_err_valid,
    input logic                     mbx_regs_proto_err_valid,
    input logic [     TENANT_W-1:0] rr_regs_ecc_corr_tenant,
    input logic [EccCountWidth-1:0] rr_regs_ecc_corr_count,

    input rank_cfg_t                          regs_cfg,
    input rank_tenant_cfg_t [NUM_TENANTS-1:0] regs_tenant_cfg,
    input rank_table_t      [ NUM_TABLES-1:0] regs_tables,

    input logic [RdSeqWidth-1:0] regs_res_rd_seq,
    input logic [REG_ADDR_W-1:0] regs_res_rd_addr,
    input logic [REG_DATA_W-1:0] regs_res_rd_data,

    input logic [NUM_TENANTS-1:0][ErrKinds-1:0][ErrCountWidth-1:0] err_count_q
);

  localparam int ErrEccCorr = 0;

  // Decode of the register map, written apart from the unit's own decode.
  function automatic logic mapped(input logic [REG_ADDR_W-1:0] addr);
    int unsigned a;
    a = 32'(addr);
    if (a % 4 != 0) begin
      return 1'b0;
    end
    if (a <= 32'h10) begin
      return 1'b1;
    end
    if (a >= 32'h100 && a < 32'h100 + 4 * NUM_TENANTS) begin
      return 1'b1;
    end
    if (a >= 32'h200 && a < 32'h200 + 16 * NUM_TENANTS) begin
      return 1'b1;
    end
    if (a >= 32'h1000 && a < 32'h1000 + 16 * NUM_TABLES) begin
      return (a % 16) != 12;
    end
    return 1'b0;
  endfunction

  logic any_err_event;
  logic corr_valid_d1_q;
  logic [TENANT_W-1:0] corr_tenant_d1_q;
  logic [EccCountWidth-1:0] corr_count_d1_q;
  logic [TENANT_W-1:0] corr_tenant_d2_q;
  logic [EccCountWidth-1:0] corr_count_d2_q;
  logic [ErrCountWidth-1:0] corr_before_d2_q;

  assign any_err_event = rr_regs_ecc_corr_valid || rr_regs_ecc_uncorr_valid ||
      ag_regs_bounds_err_valid || mbx_regs_proto_err_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corr_valid_d1_q  <= 1'b0;
      corr_tenant_d1_q <= '0;
      corr_count_d1_q  <= '0;
      corr_tenant_d2_q <= '0;
      corr_count_d2_q  <= '0;
      corr_before_d2_q <= '0;
    end else begin
      corr_valid_d1_q  <= rr_regs_ecc_corr_valid;
      corr_tenant_d1_q <= rr_regs_ecc_corr_tenant;
      corr_count_d1_q  <= rr_regs_ecc_corr_count;
      corr_tenant_d2_q <= corr_tenant_d1_q;
      corr_count_d2_q  <= corr_count_d1_q;
      corr_before_d2_q <= err_count_q[corr_tenant_d1_q][ErrEccCorr];
    end
  end

  // ACCESSES
  a_one_access :
  assert property (@(posedge clk) disable iff (!rst_n) !(mbx_regs_wr_valid && mbx_regs_rd_valid));

  a_read_finishes :
  assert property (@(posedge clk) disable iff (!rst_n)
      mbx_regs_rd_valid |=> regs_res_rd_seq == $past(
      regs_res_rd_seq
  ) + 1'b1 && regs_res_rd_addr == $past(
      mbx_regs_addr
  ));

  a_read_seq_steady :
  assert property (@(posedge clk) disable iff (!rst_n) !mbx_regs_rd_valid |=> $stable(
      regs_res_rd_seq
  ) && $stable(
      regs_res_rd_addr
  ) && $stable(
      regs_res_rd_data
  ));

  a_read_unmapped_zero :
  assert property (@(posedge clk) disable iff (!rst_n) mbx_regs_rd_valid && !mapped(
      mbx_regs_addr
  ) |=> regs_res_rd_data == '0);

  // CONFIGURATION
  a_cfg_only_by_write :
  assert property (@(posedge clk) disable iff (!rst_n) !(mbx_regs_wr_valid && mapped(
      mbx_regs_addr
  )) |=> $stable(
      regs_cfg
  ) && $stable(
      regs_tenant_cfg
  ) && $stable(
      regs_tables
  ));

  // ERROR COUNTERS
  a_counters_only_by_event :
  assert property (@(posedge clk) disable iff (!rst_n) !any_err_event |=> ##1 $stable(err_count_q));

  a_ecc_corr_adds_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      corr_valid_d1_q |=> err_count_q[corr_tenant_d2_q][ErrEccCorr] ==
      corr_before_d2_q + ErrCountWidth'(corr_count_d2_q));

endmodule
