// Per-tenant descriptor tracking and completion entries in descriptor order.
module cnmp_host_mg_cpl
  import cnmp_pkg::*;
  import cnmp_host_mg_pkg::*;
#(
    localparam int DescSlots = 2  // descriptors in progress per tenant
) (
    input logic clk,
    input logic rst_n,

    // CONFIGURATION
    // verilator lint_off UNUSEDSIGNAL
    // Only the completion ring fields are used here.
    input host_tenant_cfg_t [NUM_TENANTS-1:0] regs_tenant_cfg,
    // verilator lint_on UNUSEDSIGNAL

    // DESCRIPTORS AND BAGS
    input logic           sp_mg_desc_valid,
    input desc_track_t    sp_mg_desc,
    input logic           mg_cpl_bag_valid,
    // verilator lint_off UNUSEDSIGNAL
    // The slot and bag number go to the error log, not to the count.
    input mg_bag_result_t mg_cpl_bag,
    // verilator lint_on UNUSEDSIGNAL

    // WRITER
    output logic                       cpl_wr_valid,
    output mg_cpl_req_t                cpl_wr_req,
    input  logic                       wr_cpl_take,
    input  logic                       wr_cpl_done_valid,
    input  logic        [TENANT_W-1:0] wr_cpl_done_tenant,

    // STATUS
    output logic   [NUM_TENANTS-1:0][31:0] mg_regs_cq_tail,
    output logic                           mg_regs_cpl_valid,
    output logic   [   TENANT_W-1:0]       mg_regs_cpl_tenant,
    output logic                           mg_regs_unsent_valid,
    output logic   [   TENANT_W-1:0]       mg_regs_unsent_tenant,
    output logic   [           31:0]       mg_regs_unsent_bags,
    output cause_e                         mg_regs_unsent_cause,
    output logic   [NUM_TENANTS-1:0]       cpl_tenant_busy
);

  // TRACKERS
  typedef struct packed {
    logic [31:0] finished;
    logic [31:0] written;
    logic [31:0] aborted;
    cause_e first_cause;
  } count_t;

  logic [NUM_TENANTS-1:0][DescSlots-1:0] desc_valid_q;
  desc_track_t [NUM_TENANTS-1:0][DescSlots-1:0] desc_q;
  count_t [NUM_TENANTS-1:0][DescSlots-1:0] count_q;

  // Descriptors complete in the order their records arrive, whatever slot they use.
  logic [NUM_TENANTS-1:0][DescSlots-1:0] order_q;
  logic [NUM_TENANTS-1:0][1:0] order_count_q;
  logic [NUM_TENANTS-1:0] head;

  logic [NUM_TENANTS-1:0][31:0] tail_q;
  logic [NUM_TENANTS-1:0] full_q;
  logic [NUM_TENANTS-1:0] busy_q;  // entry picked and not yet acknowledged by B
  logic done_delay_q;
  logic [TENANT_W-1:0] done_tenant_q;

  always_comb begin
    for (int t = 0; t < NUM_TENANTS; t++) begin
      head[t] = order_q[t][0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_valid_q <= '0;
      desc_q <= '0;
      count_q <= '0;
      order_q <= '0;
      order_count_q <= '0;
    end else begin
      if (mg_cpl_bag_valid) begin
        count_t count;
        count = count_q[mg_cpl_bag.tenant][mg_cpl_bag.desc_slot];
        count.finished = count.finished + 1'b1;
        if (mg_cpl_bag.written) begin
          count.written = count.written + 1'b1;
        end else begin
          if (count.aborted == '0) begin
            count.first_cause = mg_cpl_bag.cause;
          end
          count.aborted = count.aborted + 1'b1;
        end
        count_q[mg_cpl_bag.tenant][mg_cpl_bag.desc_slot] <= count;
      end
      if (sp_mg_desc_valid) begin
        desc_valid_q[sp_mg_desc.tenant][sp_mg_desc.desc_slot] <= 1'b1;
        desc_q[sp_mg_desc.tenant][sp_mg_desc.desc_slot] <= sp_mg_desc;
      end
      if (wr_cpl_done_valid) begin
        desc_valid_q[wr_cpl_done_tenant][head[wr_cpl_done_tenant]] <= 1'b0;
        count_q[wr_cpl_done_tenant][head[wr_cpl_done_tenant]] <= '0;
      end
      for (int t = 0; t < NUM_TENANTS; t++) begin
        logic push;
        logic pop;
        push = sp_mg_desc_valid && int'(sp_mg_desc.tenant) == t;
        pop  = wr_cpl_done_valid && int'(wr_cpl_done_tenant) == t;
        if (pop) begin
          order_q[t][0] <= order_q[t][1];
        end
        if (push) begin
          if (pop ? order_count_q[t] == 2'd1 : order_count_q[t] == 2'd0) begin
            order_q[t][0] <= sp_mg_desc.desc_slot;
          end else begin
            order_q[t][1] <= sp_mg_desc.desc_slot;
          end
        end
        order_count_q[t] <= order_count_q[t] + 2'(push) - 2'(pop);
      end
    end
  end

  // RING SPACE
  // full_q lags the tail by one cycle, so a tenant stays busy one cycle past its B.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      full_q <= '0;
    end else begin
      for (int t = 0; t < NUM_TENANTS; t++) begin
        full_q[t] <= (tail_q[t] - regs_tenant_cfg[t].cq_head) == (32'h1 << regs_tenant_cfg[t].cq_log2);
      end
    end
  end

  // PICK
  logic [NUM_TENANTS-1:0] ready;
  logic [NUM_TENANTS-1:0] pick_grant;
  logic [TENANT_W-1:0] pick_idx;
  logic pick_any;
  logic pick_load;
  logic pick_valid_q;
  logic [TENANT_W-1:0] pick_tenant_q;
  logic build;

  always_comb begin
    for (int t = 0; t < NUM_TENANTS; t++) begin
      ready[t] = order_count_q[t] != '0 && desc_valid_q[t][head[t]] &&
          count_q[t][head[t]].finished == desc_q[t][head[t]].bags && !full_q[t] && !busy_q[t];
    end
  end

  cnmp_arb_rr #(
      .N(NUM_TENANTS)
  ) u_arb (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_req       (ready),
      .in_advance   (pick_load),
      .out_grant    (pick_grant),
      .out_grant_idx(pick_idx),
      .out_valid    (pick_any)
  );

  assign pick_load = !pick_valid_q && pick_any;
  assign build = pick_valid_q && (!cpl_wr_valid || wr_cpl_take);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_valid_q <= 1'b0;
      pick_tenant_q <= '0;
      cpl_wr_valid <= 1'b0;
      busy_q <= '0;
      done_delay_q <= 1'b0;
      done_tenant_q <= '0;
    end else begin
      if (pick_load) begin
        pick_valid_q  <= 1'b1;
        pick_tenant_q <= pick_idx;
      end else if (build) begin
        pick_valid_q <= 1'b0;
      end
      if (build) begin
        cpl_wr_valid <= 1'b1;
      end else if (wr_cpl_take) begin
        cpl_wr_valid <= 1'b0;
      end
      done_delay_q <= wr_cpl_done_valid;
      if (wr_cpl_done_valid) begin
        done_tenant_q <= wr_cpl_done_tenant;
      end
      busy_q <= (busy_q | (pick_load ? pick_grant : '0)) &
          ~(done_delay_q ? NUM_TENANTS'(1) << done_tenant_q : '0);
    end
  end

  // ENTRY
  // verilator lint_off UNUSEDSIGNAL
  // The entry takes the record fields and counts, not the bookkeeping beside them.
  desc_track_t pick_desc;
  count_t pick_count;
  // verilator lint_on UNUSEDSIGNAL
  logic [AXI_ADDR_W-1:0] pick_cq_base;
  logic [4:0] pick_cq_log2;
  logic [31:0] pick_tail;
  logic [31:0] pick_index;
  logic [31:0] pick_aborted;
  logic pick_stopped;
  logic pick_short;
  cause_e pick_first_cause;

  assign pick_desc = desc_q[pick_tenant_q][head[pick_tenant_q]];
  assign pick_count = count_q[pick_tenant_q][head[pick_tenant_q]];
  assign pick_cq_base = regs_tenant_cfg[pick_tenant_q].cq_base;
  assign pick_cq_log2 = regs_tenant_cfg[pick_tenant_q].cq_log2;
  assign pick_tail = tail_q[pick_tenant_q];
  assign pick_index = pick_tail & ((32'h1 << pick_cq_log2) - 1'b1);

  // Every bag of the descriptor that was not written counts as aborted, including bags that a
  // refusal, an AXI read error or a teardown kept from being dispatched.
  assign pick_stopped = pick_desc.status == CPL_DESC || pick_desc.status == CPL_AXI;
  assign pick_short = pick_desc.total != pick_count.written;
  assign pick_aborted = pick_desc.total - pick_count.written;

  always_comb begin
    if (pick_stopped) begin
      pick_first_cause = pick_desc.cause;
    end else if (pick_count.aborted != '0) begin
      pick_first_cause = pick_count.first_cause;
    end else if (pick_short) begin
      pick_first_cause = pick_desc.cause;
    end else begin
      pick_first_cause = CAUSE_NONE;
    end
  end

  always_ff @(posedge clk) begin
    if (build) begin
      cpl_wr_req.tenant <= pick_tenant_q;
      cpl_wr_req.addr <= pick_cq_base + {26'b0, pick_index, 6'b0};
      cpl_wr_req.entry <= '{
          phase: !pick_tail[pick_cq_log2],
          reserved_hi: '0,
          bags_aborted: pick_aborted,
          bags_written: pick_count.written,
          desc_index: pick_desc.desc_index,
          reserved_lo: '0,
          first_cause: pick_first_cause,
          status: pick_stopped ? pick_desc.status : pick_short ? CPL_ABORTED : CPL_OK,
          tag: pick_desc.tag
      };
    end
  end

  // UNSENT BAGS
  // Bags never dispatched reach no merge slot, so they are counted here, once per descriptor.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mg_regs_unsent_valid  <= 1'b0;
      mg_regs_unsent_tenant <= '0;
      mg_regs_unsent_bags   <= '0;
      mg_regs_unsent_cause  <= CAUSE_NONE;
    end else begin
      mg_regs_unsent_valid <= build && pick_desc.total != pick_desc.bags;
      if (build) begin
        mg_regs_unsent_tenant <= pick_tenant_q;
        mg_regs_unsent_bags   <= pick_desc.total - pick_desc.bags;
        mg_regs_unsent_cause  <= pick_desc.cause;
      end
    end
  end

  // TAIL AND INTERRUPT CAUSE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_q <= '0;
      mg_regs_cpl_valid <= 1'b0;
      mg_regs_cpl_tenant <= '0;
    end else begin
      mg_regs_cpl_valid <= wr_cpl_done_valid;
      if (wr_cpl_done_valid) begin
        tail_q[wr_cpl_done_tenant] <= tail_q[wr_cpl_done_tenant] + 1'b1;
        mg_regs_cpl_tenant <= wr_cpl_done_tenant;
      end
    end
  end

  // A tenant with a descriptor record is busy, so teardown waits for every completion entry.
  assign mg_regs_cq_tail = tail_q;

  always_comb begin
    for (int t = 0; t < NUM_TENANTS; t++) begin
      cpl_tenant_busy[t] = busy_q[t] || order_count_q[t] != '0;
    end
  end

endmodule
