// Per-tenant error logs, bag counters and the interrupt status of the host registers.
module cnmp_host_regs_log
  import cnmp_pkg::*;
  import cnmp_host_regs_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // SOFTWARE ACCESS
    input logic                         log_irq_clear_valid,
    input logic [                 31:0] log_irq_clear,
    input logic [                 31:0] log_irq_enable,
    input logic                         log_causes_clear_valid,
    input logic [         TENANT_W-1:0] log_causes_clear_tenant,
    input logic [HREG_ERR_CAUSES_W-1:0] log_causes_clear,

    // ERRORS
    input logic                     df_regs_err_valid,
    input host_err_t                df_regs_err,
    input logic                     mg_regs_err_valid,
    input host_err_t                mg_regs_err,
    input logic                     sp_regs_desc_valid,
    input logic      [TENANT_W-1:0] sp_regs_desc_tenant,
    input logic                     sp_regs_desc_slot,
    input logic      [        31:0] sp_regs_desc_index,

    // COUNTERS
    input logic                  mg_regs_cpl_valid,
    input logic   [TENANT_W-1:0] mg_regs_cpl_tenant,
    input logic                  mg_regs_bag_done_valid,
    input logic                  mg_regs_bag_abort_valid,
    input logic   [TENANT_W-1:0] mg_regs_bag_tenant,
    input logic                  mg_regs_unsent_valid,
    input logic   [TENANT_W-1:0] mg_regs_unsent_tenant,
    input logic   [        31:0] mg_regs_unsent_bags,
    input cause_e                mg_regs_unsent_cause,
    input logic   [         2:0] mg_regs_stale_drop,

    // STATE
    output hreg_log_t [NUM_TENANTS-1:0] log_tenant,
    output logic      [           31:0] log_irq_status,
    output logic      [           31:0] log_stale_drops,
    output logic                        irq
);

  localparam int DescSlots = 2;

  hreg_log_t [NUM_TENANTS-1:0] log_q;
  hreg_log_t [NUM_TENANTS-1:0] log_shown;  // log_q with the pending bags added
  logic [NUM_TENANTS-1:0][DescSlots-1:0][31:0] desc_index_q;
  logic unsent_pend_q;
  logic [TENANT_W-1:0] unsent_tenant_q;
  logic [31:0] unsent_bags_q;
  logic [NUM_TENANTS-1:0] unsent_pend_hit;
  logic [31:0] unsent_count;
  logic [31:0] unsent_aborted;
  logic [31:0] irq_status_q;
  logic [31:0] stale_drops_q;
  logic irq_q;

  // DESCRIPTOR POSITIONS
  // The merge names a bag's descriptor by slot, so the ring position of each slot is kept
  // from the splitter's descriptor start. A slot is reused only after its completion.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_index_q <= '0;
    end else if (sp_regs_desc_valid) begin
      desc_index_q[sp_regs_desc_tenant][sp_regs_desc_slot] <= sp_regs_desc_index;
    end
  end

  // UNSENT BAGS
  // The bags of a descriptor that were never dispatched reach the two bag counters a cycle
  // late, to keep the merge's unsent outputs out of the 32-bit adds. Every read sees the
  // pending number added, so software sees the counters move in the cycle of the report.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unsent_pend_q <= 1'b0;
    end else begin
      unsent_pend_q <= mg_regs_unsent_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (mg_regs_unsent_valid) begin
      unsent_tenant_q <= mg_regs_unsent_tenant;
      unsent_bags_q   <= mg_regs_unsent_bags;
    end
  end

  assign unsent_count   = log_q[unsent_tenant_q].count + unsent_bags_q;
  assign unsent_aborted = log_q[unsent_tenant_q].bags_aborted + unsent_bags_q;

  always_comb begin
    for (int t = 0; t < NUM_TENANTS; t++) begin
      unsent_pend_hit[t] = unsent_pend_q && int'(unsent_tenant_q) == t;
      log_shown[t] = log_q[t];
      if (unsent_pend_hit[t]) begin
        log_shown[t].count = unsent_count;
        log_shown[t].bags_aborted = unsent_aborted;
      end
    end
  end

  // ERROR RECORDS
  hreg_log_t [NUM_TENANTS-1:0] log_next;

  always_comb begin
    for (int t = 0; t < NUM_TENANTS; t++) begin
      logic df_hit;
      logic mg_hit;
      logic unsent_hit;
      logic abort_hit;
      // verilator lint_off UNUSEDSIGNAL
      // The tenant is known from the loop.
      host_err_t err;
      // verilator lint_on UNUSEDSIGNAL
      df_hit = df_regs_err_valid && int'(df_regs_err.tenant) == t;
      mg_hit = mg_regs_err_valid && int'(mg_regs_err.tenant) == t;
      unsent_hit = mg_regs_unsent_valid && int'(mg_regs_unsent_tenant) == t;
      abort_hit = mg_regs_bag_abort_valid && int'(mg_regs_bag_tenant) == t;
      log_next[t] = log_shown[t];

      // Both errors of one cycle are counted, and the record keeps the merge one. Bags that
      // were never dispatched are counted as errors together and leave the record as it was.
      log_next[t].count = log_shown[t].count + 32'(df_hit) + 32'(mg_hit);
      if (log_causes_clear_valid && int'(log_causes_clear_tenant) == t) begin
        log_next[t].causes = log_q[t].causes & ~log_causes_clear;
      end
      if (df_hit) begin
        log_next[t].causes[df_regs_err.cause] = 1'b1;
      end
      if (mg_hit) begin
        log_next[t].causes[mg_regs_err.cause] = 1'b1;
      end
      if (unsent_hit) begin
        log_next[t].causes[mg_regs_unsent_cause] = 1'b1;
      end

      err = mg_hit ? mg_regs_err : df_regs_err;
      if (df_hit || mg_hit) begin
        log_next[t].cause = err.cause;
        log_next[t].slot = err.bag_valid ? err.merge_slot : '0;
        log_next[t].bag = err.bag_valid ? err.bag : '0;
        log_next[t].bag_valid = err.bag_valid;
        log_next[t].desc_valid = err.desc_valid;
        log_next[t].desc_index = !err.desc_valid ? '0 :
            mg_hit ? desc_index_q[t][err.desc_slot] : err.desc_index;
        log_next[t].dest_valid = err.dest_valid;
        log_next[t].dest = err.dest_valid ? err.dest : '0;
      end

      if (mg_regs_bag_done_valid && int'(mg_regs_bag_tenant) == t) begin
        log_next[t].bags_done = log_q[t].bags_done + 1'b1;
      end
      if (abort_hit) begin
        log_next[t].bags_aborted = log_shown[t].bags_aborted + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_q <= '0;
    end else begin
      log_q <= log_next;
    end
  end

  // STALE DROPS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stale_drops_q <= '0;
    end else if (mg_regs_stale_drop != '0) begin
      stale_drops_q <= stale_drops_q + 32'(mg_regs_stale_drop);
    end
  end

  // INTERRUPTS
  // A bit set in the cycle of its clear stays set, so no event is lost.
  logic [31:0] irq_set;

  always_comb begin
    irq_set = '0;
    if (mg_regs_cpl_valid) begin
      irq_set[HREG_IRQ_CPL_LSB+int'(mg_regs_cpl_tenant)] = 1'b1;
    end
    if (df_regs_err_valid) begin
      irq_set[HREG_IRQ_ERR_LSB+int'(df_regs_err.tenant)] = 1'b1;
    end
    if (mg_regs_err_valid) begin
      irq_set[HREG_IRQ_ERR_LSB+int'(mg_regs_err.tenant)] = 1'b1;
    end
    if (mg_regs_unsent_valid) begin
      irq_set[HREG_IRQ_ERR_LSB+int'(mg_regs_unsent_tenant)] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= '0;
      irq_q <= 1'b0;
    end else begin
      if (log_irq_clear_valid) begin
        irq_status_q <= (irq_status_q & ~log_irq_clear) | irq_set;
      end else begin
        irq_status_q <= irq_status_q | irq_set;
      end
      irq_q <= |(irq_status_q & log_irq_enable);
    end
  end

  // OUTPUTS
  assign log_tenant = log_shown;
  assign log_irq_status = irq_status_q;
  assign log_stale_drops = stale_drops_q;
  assign irq = irq_q;

endmodule
