// Read return: ECC, burst assembly, return buffer and release to the reduction.
module cnmp_rank_read_return
  import cnmp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // DRAM read data
    input logic [NUM_SUBCH-1:0]                  dram_rank_rd_valid,
    input logic [NUM_SUBCH-1:0][DRAM_DATA_W-1:0] dram_rank_rd_data,

    // Address generator
    output logic                    rr_ag_free_valid,
    output logic     [RB_IDX_W-1:0] rr_ag_free_idx,
    input  logic                    ag_rr_alloc_valid,
    input  rb_meta_t                ag_rr_alloc_meta,

    // DRAM schedulers
    input logic [NUM_SUBCH-1:0]               ds_rr_rd_valid,
    input logic [NUM_SUBCH-1:0][RB_IDX_W-1:0] ds_rr_rd_idx,
    input logic [NUM_SUBCH-1:0]               ds_rr_discard_valid,
    input logic [NUM_SUBCH-1:0][RB_IDX_W-1:0] ds_rr_discard_idx,

    // Slots, for the checker's idle rule
    /* verilator lint_off UNUSEDSIGNAL */
    input slot_state_t [RANK_SLOTS-1:0] slots_state,
    /* verilator lint_on UNUSEDSIGNAL */

    // Scheduler
    output logic [1:0] rr_sched_rb_free,

    // Reduction
    output logic      rr_rd_valid,
    output rr_burst_t rr_rd_burst,
    input  logic      rd_rr_ready,

    // Registers
    output logic                rr_regs_ecc_corr_valid,
    output logic [TENANT_W-1:0] rr_regs_ecc_corr_tenant,
    output logic [         4:0] rr_regs_ecc_corr_count,
    output logic                rr_regs_ecc_uncorr_valid,
    output logic [TENANT_W-1:0] rr_regs_ecc_uncorr_tenant
);

  localparam int EccCountWidth = $clog2(2 * BEATS_PER_CYCLE + 1);
  localparam int ParamWidth = 2 * FP32_W;

  // SUBCHANNEL ECC AND ASSEMBLY
  logic [NUM_SUBCH-1:0] ecc_wr_valid;
  logic [NUM_SUBCH-1:0][RB_IDX_W-1:0] ecc_wr_idx;
  logic [NUM_SUBCH-1:0][PAYLOAD_W-1:0] ecc_wr_data;
  logic [NUM_SUBCH-1:0][EccCountWidth-1:0] ecc_wr_corr_count;
  logic [NUM_SUBCH-1:0] ecc_wr_uncorr;
  logic [NUM_SUBCH-1:0] wr_ecc_taken;

  for (genvar subch = 0; subch < NUM_SUBCH; subch++) begin : g_subch
    cnmp_rank_rr_ecc u_ecc (
        .clk              (clk),
        .rst_n            (rst_n),
        .ds_rr_rd_valid   (ds_rr_rd_valid[subch]),
        .ds_rr_rd_idx     (ds_rr_rd_idx[subch]),
        .dram_rr_rd_valid (dram_rank_rd_valid[subch]),
        .dram_rr_rd_data  (dram_rank_rd_data[subch]),
        .ecc_wr_valid     (ecc_wr_valid[subch]),
        .ecc_wr_idx       (ecc_wr_idx[subch]),
        .ecc_wr_data      (ecc_wr_data[subch]),
        .ecc_wr_corr_count(ecc_wr_corr_count[subch]),
        .ecc_wr_uncorr    (ecc_wr_uncorr[subch]),
        .wr_ecc_taken     (wr_ecc_taken[subch])
    );
  end

  // WRITE PORT
  // Subchannel 0 goes first. Each subchannel completes at most one burst every two cycles,
  // so a burst of subchannel 1 waits at most one cycle and its register is free in time.
  logic wr_valid;
  logic wr_subch;
  logic [RB_IDX_W-1:0] wr_idx;
  logic [PAYLOAD_W-1:0] wr_data;

  assign wr_valid = |ecc_wr_valid;
  assign wr_subch = !ecc_wr_valid[0];
  assign wr_idx = ecc_wr_idx[wr_subch];
  assign wr_data = ecc_wr_data[wr_subch];
  assign wr_ecc_taken[0] = ecc_wr_valid[0];
  assign wr_ecc_taken[1] = ecc_wr_valid[1] && !ecc_wr_valid[0];

  // RETURN BUFFER
  logic rel_rb_rd_valid;
  logic [RB_IDX_W-1:0] rel_rb_rd_idx;
  logic [PAYLOAD_W-1:0] rb_rel_rd_data;

  cnmp_ram_1r1w #(
      .WIDTH(PAYLOAD_W),
      .DEPTH(RB_ENTRIES)
  ) u_rb (
      .clk      (clk),
      .in_re    (rel_rb_rd_valid),
      .in_raddr (rel_rb_rd_idx),
      .out_rdata(rb_rel_rd_data),
      .in_we    (wr_valid),
      .in_waddr (wr_idx),
      .in_wdata (wr_data)
  );

  // ENTRY STATE AND RELEASE
  cnmp_rank_rr_release u_release (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .rr_ag_free_valid         (rr_ag_free_valid),
      .rr_ag_free_idx           (rr_ag_free_idx),
      .ag_rr_alloc_valid        (ag_rr_alloc_valid),
      .ag_rr_alloc_meta         (ag_rr_alloc_meta),
      .wr_rel_fill_valid        (wr_valid),
      .wr_rel_fill_idx          (wr_idx),
      .wr_rel_fill_corr_count   (ecc_wr_corr_count[wr_subch]),
      .wr_rel_fill_uncorr       (ecc_wr_uncorr[wr_subch]),
      .wr_rel_fill_param        (wr_data[PAYLOAD_W-1-:ParamWidth]),
      .ds_rel_discard_valid     (ds_rr_discard_valid),
      .ds_rel_discard_idx       (ds_rr_discard_idx),
      .rel_rb_rd_valid          (rel_rb_rd_valid),
      .rel_rb_rd_idx            (rel_rb_rd_idx),
      .rb_rel_rd_data           (rb_rel_rd_data),
      .rr_rd_valid              (rr_rd_valid),
      .rr_rd_burst              (rr_rd_burst),
      .rd_rr_ready              (rd_rr_ready),
      .rr_sched_rb_free         (rr_sched_rb_free),
      .rr_regs_ecc_corr_valid   (rr_regs_ecc_corr_valid),
      .rr_regs_ecc_corr_tenant  (rr_regs_ecc_corr_tenant),
      .rr_regs_ecc_corr_count   (rr_regs_ecc_corr_count),
      .rr_regs_ecc_uncorr_valid (rr_regs_ecc_uncorr_valid),
      .rr_regs_ecc_uncorr_tenant(rr_regs_ecc_uncorr_tenant)
  );

endmodule
