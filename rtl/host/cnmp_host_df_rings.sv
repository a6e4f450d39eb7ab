// Submission rings: descriptor reads, descriptor checks and two descriptor slots per tenant.
module cnmp_host_df_rings
  import cnmp_pkg::*;
  import cnmp_host_df_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // verilator lint_off UNUSEDSIGNAL
    // The global enable, the rings and the prefetch region are used here.
    input host_cfg_t                                regs_cfg,
    input host_tenant_cfg_t [NUM_TENANTS-1:0]       regs_tenant_cfg,
    // verilator lint_on UNUSEDSIGNAL
    input host_table_t      [ NUM_TABLES-1:0]       regs_tables,
    input logic             [NUM_TENANTS-1:0][31:0] regs_df_sq_tail,

    output logic [NUM_TENANTS-1:0][31:0] df_regs_sq_head,

    // READS
    output df_rd_req_t [NUM_TENANTS-1:0] rings_axi_req,
    input  logic                         axi_issue_valid,
    input  logic       [   TENANT_W-1:0] axi_issue_tenant,
    // verilator lint_off UNUSEDSIGNAL
    // Only the stream of an issued read is used here.
    input  df_rd_req_t                   axi_issue_req,
    // verilator lint_on UNUSEDSIGNAL

    input logic                  axi_rings_desc_valid,
    input logic [  TENANT_W-1:0] axi_rings_desc_tenant,
    input logic                  axi_rings_desc_slot,
    input logic                  axi_rings_desc_error,
    input logic [AXI_DATA_W-1:0] axi_rings_desc_data,

    // DESCRIPTORS
    output logic     [NUM_TENANTS-1:0] rings_items_valid,
    output df_desc_t [NUM_TENANTS-1:0] rings_items_desc,
    input  logic                       items_rings_retire_valid,
    input  logic     [   TENANT_W-1:0] items_rings_retire_tenant,

    // COMPLETIONS
    input logic                mg_df_cpl_valid,
    input logic [TENANT_W-1:0] mg_df_cpl_tenant,

    output logic [NUM_TENANTS-1:0] rings_tenant_busy
);

  localparam int Slots = 2;

  logic [NUM_TENANTS-1:0][31:0] head_q;  // next descriptor to read
  logic [NUM_TENANTS-1:0][31:0] published_q;  // descriptors read, in ring order
  logic [NUM_TENANTS-1:0] pub_slot_q;  // slot of the next descriptor to publish
  logic [NUM_TENANTS-1:0][Slots-1:0] returned_q;  // data in, not yet published
  logic [NUM_TENANTS-1:0] wr_slot_q;
  logic [NUM_TENANTS-1:0] rd_slot_q;
  logic [NUM_TENANTS-1:0][1:0] alloc_q;  // descriptors read and not yet completed, 0 to 2
  logic [NUM_TENANTS-1:0][1:0] open_q;  // descriptors read and not yet retired by the items
  logic [NUM_TENANTS-1:0][Slots-1:0] held_q;
  df_desc_t [NUM_TENANTS-1:0] current_q;  // descriptor of the read slot
  logic move_valid_q;  // next descriptor of a tenant on its way out of the RAM
  logic [TENANT_W-1:0] move_tenant_q;
  df_desc_t next_rdata;
  logic [NUM_TENANTS-1:0][Slots-1:0][31:0] index_q;  // ring position of each slot
  df_rd_req_t [NUM_TENANTS-1:0] req_q;

  // DESCRIPTOR READ REQUESTS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_q <= '0;
    end else begin
      for (int t = 0; t < NUM_TENANTS; t++) begin
        // verilator lint_off UNUSEDSIGNAL
        host_tenant_cfg_t tcfg;
        // verilator lint_on UNUSEDSIGNAL
        logic [31:0] mask;
        df_rd_req_t req;
        tcfg = regs_tenant_cfg[t];
        mask = ~(32'hFFFF_FFFF << tcfg.sq_log2);
        req = '0;
        req.valid = regs_cfg.enable && tcfg.enable && !tcfg.teardown &&
            regs_df_sq_tail[t] != head_q[t] && alloc_q[t] != 2'd2;
        req.stream = STREAM_DESC;
        req.slot = wr_slot_q[t];
        req.line = tcfg.sq_base[AXI_ADDR_W-1:6] + DF_LINE_W'(head_q[t] & mask);
        req.beats = DF_BEATS_W'(1);
        req_q[t] <= req;
      end
    end
  end

  assign rings_axi_req   = req_q;
  assign df_regs_sq_head = published_q;

  // DESCRIPTOR CHECK
  logic check_valid_q;
  logic [TENANT_W-1:0] check_tenant_q;
  logic check_slot_q;
  logic check_error_q;
  // verilator lint_off UNUSEDSIGNAL
  desc_t check_desc_q;
  // verilator lint_on UNUSEDSIGNAL

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_valid_q  <= 1'b0;
      check_tenant_q <= '0;
      check_slot_q   <= 1'b0;
      check_error_q  <= 1'b0;
    end else begin
      check_valid_q <= axi_rings_desc_valid;
      if (axi_rings_desc_valid) begin
        check_tenant_q <= axi_rings_desc_tenant;
        check_slot_q   <= axi_rings_desc_slot;
        check_error_q  <= axi_rings_desc_error;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (axi_rings_desc_valid) begin
      check_desc_q <= desc_t'(axi_rings_desc_data);
    end
  end

  // verilator lint_off UNUSEDSIGNAL
  host_table_t check_table;
  host_tenant_cfg_t check_tcfg;
  // verilator lint_on UNUSEDSIGNAL
  logic check_bad;
  df_desc_t check_rec;

  assign check_table = regs_tables[check_desc_q.table_id];
  assign check_tcfg  = regs_tenant_cfg[check_tenant_q];

  always_comb begin
    logic weighted;
    logic [DF_PF_LINES_W:0] region_end;
    weighted   = check_desc_q.op == OP_WSUM;
    region_end = {1'b0, check_tcfg.pf_base} + {1'b0, check_tcfg.pf_size};
    check_bad  = 1'b0;
    if (check_desc_q.op > OP_MEAN) check_bad = 1'b1;
    if (!check_table.valid || check_table.owner != check_tenant_q) check_bad = 1'b1;
    if (check_desc_q.fmt != check_table.fmt || check_desc_q.fmt > FMT_INT4) check_bad = 1'b1;
    if (check_desc_q.dim != 16'(check_table.dim) || check_desc_q.dim < 16'(16) ||
        check_desc_q.dim > 16'(MAX_DIM) || check_desc_q.dim[3:0] != '0) begin
      check_bad = 1'b1;
    end
    if (check_desc_q.idx_ptr[1:0] != '0 || check_desc_q.off_ptr[1:0] != '0 ||
        check_desc_q.out_ptr[5:0] != '0) begin
      check_bad = 1'b1;
    end
    if (weighted && check_desc_q.wgt_ptr[1:0] != '0) check_bad = 1'b1;

    // A prefetch region too small for the rings, or past the buffer, refuses the descriptor.
    if (check_tcfg.pf_size < DF_PF_LINES_W'(DF_PF_MIN_LINES) ||
        region_end > (DF_PF_LINES_W + 1)'(DF_PF_LINES)) begin
      check_bad = 1'b1;
    end

    check_rec = '0;
    check_rec.desc_index = index_q[check_tenant_q][check_slot_q];
    if (check_error_q) begin
      check_rec.axi_error = 1'b1;
    end else begin
      check_rec.refused = check_bad;
      check_rec.op = check_desc_q.op;
      check_rec.fmt = check_desc_q.fmt;
      check_rec.det = check_desc_q.det;
      check_rec.table_id = check_desc_q.table_id;
      check_rec.dim = check_desc_q.dim[DIM_W-1:0];
      check_rec.tag = check_desc_q.tag;
      check_rec.bags = check_desc_q.bags;
      check_rec.idx_ptr = check_desc_q.idx_ptr;
      check_rec.off_ptr = check_desc_q.off_ptr;
      check_rec.wgt_ptr = check_desc_q.wgt_ptr;
      check_rec.out_ptr = check_desc_q.out_ptr;
    end
  end

  // DESCRIPTOR SLOTS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q <= '0;
      published_q <= '0;
      pub_slot_q <= '0;
      returned_q <= '0;
      wr_slot_q <= '0;
      rd_slot_q <= '0;
      alloc_q <= '0;
      open_q <= '0;
      held_q <= '0;
      index_q <= '0;
    end else begin
      for (int t = 0; t < NUM_TENANTS; t++) begin
        logic issue_here;
        logic retire_here;
        logic posted_here;
        logic [31:0] mask;
        mask = ~(32'hFFFF_FFFF << regs_tenant_cfg[t].sq_log2);
        issue_here = axi_issue_valid && int'(axi_issue_tenant) == t &&
            axi_issue_req.stream == STREAM_DESC;
        retire_here = items_rings_retire_valid && int'(items_rings_retire_tenant) == t;
        posted_here = mg_df_cpl_valid && int'(mg_df_cpl_tenant) == t;
        if (issue_here) begin
          head_q[t] <= head_q[t] + 1'b1;
          wr_slot_q[t] <= !wr_slot_q[t];
          index_q[t][wr_slot_q[t]] <= head_q[t] & mask;
        end
        if (retire_here) begin
          rd_slot_q[t] <= !rd_slot_q[t];
          held_q[t][rd_slot_q[t]] <= 1'b0;
        end
        if (check_valid_q && int'(check_tenant_q) == t) begin
          held_q[t][check_slot_q] <= 1'b1;
        end

        // SQ_HEAD moves only over descriptors whose data is in, so software may reuse
        // every ring entry below it.
        if (returned_q[t][pub_slot_q[t]]) begin
          published_q[t] <= published_q[t] + 1'b1;
          pub_slot_q[t] <= !pub_slot_q[t];
          returned_q[t][pub_slot_q[t]] <= 1'b0;
        end
        if (axi_rings_desc_valid && int'(axi_rings_desc_tenant) == t) begin
          returned_q[t][axi_rings_desc_slot] <= 1'b1;
        end
        // A descriptor keeps its allocation until its completion entry has posted, so no more
        // than two of a tenant are in progress anywhere in the host.
        if (issue_here || retire_here) begin
          open_q[t] <= open_q[t] + 2'(issue_here) - 2'(retire_here);
        end
        if (issue_here || posted_here) begin
          alloc_q[t] <= alloc_q[t] + 2'(issue_here) - 2'(posted_here);
        end
      end
    end
  end

  // DESCRIPTOR STORE
  // Only the descriptor of each read slot is in flops, because the items and prefetch units
  // read every tenant's at once. The other slot waits in a RAM of one word per tenant and
  // moves into the flops in the cycle after the retire, so the next descriptor is offered a
  // cycle later. A check that lands on the slot becoming current in the retire cycle goes
  // straight to the flops, as the RAM read of that cycle returns the old word.
  logic retire_check;
  logic check_current;
  logic next_we;
  logic move_re;

  assign retire_check = items_rings_retire_valid && items_rings_retire_tenant == check_tenant_q;
  assign check_current = check_slot_q == (rd_slot_q[check_tenant_q] ^ retire_check);
  assign next_we = check_valid_q && !check_current;
  assign move_re = items_rings_retire_valid
      && held_q[items_rings_retire_tenant][!rd_slot_q[items_rings_retire_tenant]];

  cnmp_ram_1r1w #(
      .WIDTH($bits(df_desc_t)),
      .DEPTH(NUM_TENANTS)
  ) u_next_ram (
      .clk      (clk),
      .in_re    (move_re),
      .in_raddr (items_rings_retire_tenant),
      .out_rdata(next_rdata),
      .in_we    (next_we),
      .in_waddr (check_tenant_q),
      .in_wdata (check_rec)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      move_valid_q  <= 1'b0;
      move_tenant_q <= '0;
    end else begin
      move_valid_q <= move_re;
      if (move_re) begin
        move_tenant_q <= items_rings_retire_tenant;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      current_q <= '0;
    end else begin
      if (check_valid_q && check_current) begin
        current_q[check_tenant_q] <= check_rec;
      end
      if (move_valid_q) begin
        current_q[move_tenant_q] <= next_rdata;
      end
    end
  end

  always_comb begin
    for (int t = 0; t < NUM_TENANTS; t++) begin
      rings_items_valid[t] = held_q[t][rd_slot_q[t]]
          && !(move_valid_q && move_tenant_q == TENANT_W'(t));
      rings_items_desc[t] = current_q[t];
      rings_tenant_busy[t] = open_q[t] != '0;
    end
  end

endmodule
