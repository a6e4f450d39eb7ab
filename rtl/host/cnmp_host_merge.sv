// Host merge reducer: slot memory, FP32 merge of partial chunks, result writes and completions.
module cnmp_host_merge
  import cnmp_pkg::*;
  import cnmp_host_mg_pkg::*;
#(
    localparam int BusyEntries = MG_BUSY_STAGES * MG_LANES,
    localparam int TraceLanes  = 4
) (
    input logic clk,
    input logic rst_n,

    // CONFIGURATION AND STATUS
    // verilator lint_off UNUSEDSIGNAL
    // Global control does not reach the merge, and only teardown and the completion ring of the
    // tenant configuration are used.
    input  host_cfg_t                                regs_cfg,
    input  host_tenant_cfg_t [NUM_TENANTS-1:0]       regs_tenant_cfg,
    // verilator lint_on UNUSEDSIGNAL
    output logic             [NUM_TENANTS-1:0][31:0] mg_regs_cq_tail,
    output logic                                     mg_regs_err_valid,
    output host_err_t                                mg_regs_err,
    output logic                                     mg_regs_cpl_valid,
    output logic             [   TENANT_W-1:0]       mg_regs_cpl_tenant,
    output logic                                     mg_regs_bag_done_valid,
    output logic                                     mg_regs_bag_abort_valid,
    output logic             [   TENANT_W-1:0]       mg_regs_bag_tenant,
    output logic                                     mg_regs_unsent_valid,
    output logic             [   TENANT_W-1:0]       mg_regs_unsent_tenant,
    output logic             [           31:0]       mg_regs_unsent_bags,
    output cause_e                                   mg_regs_unsent_cause,
    output logic             [            2:0]       mg_regs_stale_drop,
    output logic             [NUM_TENANTS-1:0]       mg_regs_tenant_idle,

    // SPLITTER
    output logic                                        mg_sp_slot_valid,
    output logic        [    MSLOT_W-1:0]               mg_sp_slot,
    output logic        [      GEN_W-1:0]               mg_sp_gen,
    input  logic                                        sp_mg_slot_take,
    input  logic                                        sp_mg_bag_start_valid,
    input  bag_start_t                                  sp_mg_bag_start,
    input  logic                                        sp_mg_bag_end_valid,
    input  bag_end_t                                    sp_mg_bag_end,
    input  logic                                        sp_mg_desc_valid,
    input  desc_track_t                                 sp_mg_desc,
    output logic                                        mg_sp_release_valid,
    output logic        [   TENANT_W-1:0]               mg_sp_release_tenant,
    output logic                                        mg_sp_stop_valid,
    output logic        [   TENANT_W-1:0]               mg_sp_stop_tenant,
    output logic        [    MSLOT_W-1:0]               mg_sp_stop_slot,
    input  logic        [ TraceLanes-1:0]               sp_mg_trace_valid,
    input  logic        [ TraceLanes-1:0][TENANT_W-1:0] sp_mg_trace_tenant,
    input  logic        [ TraceLanes-1:0][  DEST_W-1:0] sp_mg_trace_dest,
    input  logic        [ TraceLanes-1:0][ RSLOT_W-1:0] sp_mg_trace_slot,
    output logic        [NUM_TENANTS-1:0]               mg_sp_trace_full,

    // DESCRIPTOR FETCH AND SPLITTER, completion posted
    output logic                mg_df_cpl_valid,
    output logic [TENANT_W-1:0] mg_df_cpl_tenant,

    // CHANNEL PORTS
    input logic [NUM_CHANNELS-1:0] cp_mg_chunk_valid,
    input host_chunk_t [NUM_CHANNELS-1:0] cp_mg_chunk,
    output logic [NUM_CHANNELS-1:0] mg_cp_chunk_ready,
    input logic [NUM_CHANNELS-1:0] cp_mg_timeout_valid,
    input host_abort_report_t [NUM_CHANNELS-1:0] cp_mg_timeout,
    output logic [NUM_CHANNELS-1:0] mg_cp_timeout_ready,
    output logic mg_cp_abort_valid,
    output host_abort_t mg_cp_abort,
    input logic [NUM_CHANNELS-1:0] cp_mg_abort_ack,
    input logic [NUM_DEST-1:0][RANK_SLOTS-1:0][TERM_COUNT_W-1:0] cp_mg_terms,
    output logic mg_cp_term_grant_valid,
    output logic [DEST_W-1:0] mg_cp_term_grant_dest,
    output logic [RSLOT_W-1:0] mg_cp_term_grant_slot,

    // AXI4 WRITE
    output logic [    AXI_ID_W-1:0] m_axi_awid,
    output logic [  AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic [             7:0] m_axi_awlen,
    output logic [             2:0] m_axi_awsize,
    output logic [             1:0] m_axi_awburst,
    output logic                    m_axi_awvalid,
    input  logic                    m_axi_awready,
    output logic [  AXI_DATA_W-1:0] m_axi_wdata,
    output logic [AXI_DATA_W/8-1:0] m_axi_wstrb,
    output logic                    m_axi_wlast,
    output logic                    m_axi_wvalid,
    input  logic                    m_axi_wready,
    input  logic [    AXI_ID_W-1:0] m_axi_bid,
    input  logic [             1:0] m_axi_bresp,
    input  logic                    m_axi_bvalid,
    output logic                    m_axi_bready
);

  // INPUT SELECTION
  logic [MG_LANES-1:0] in_lane_valid_s1;
  mg_lane_t [MG_LANES-1:0] in_lane_s1;
  logic in_wr_rd_valid_s1;
  logic [MG_BANK_W-1:0] in_wr_rd_bank_s1;
  logic [MSLOT_W-1:0] in_wr_rd_slot_s1;
  logic in_wr_rd_go;
  logic [BusyEntries-1:0] add_in_busy_valid;
  mg_addr_t [BusyEntries-1:0] add_in_busy_addr;
  logic [MG_BANKS-1:0] add_in_wb_block;
  logic wr_in_rd_valid;
  mg_addr_t wr_in_rd_addr;

  cnmp_host_mg_in u_in (
      .clk              (clk),
      .rst_n            (rst_n),
      .cp_mg_chunk_valid(cp_mg_chunk_valid),
      .cp_mg_chunk      (cp_mg_chunk),
      .mg_cp_chunk_ready(mg_cp_chunk_ready),
      .add_in_busy_valid(add_in_busy_valid),
      .add_in_busy_addr (add_in_busy_addr),
      .add_in_wb_block  (add_in_wb_block),
      .wr_in_rd_valid   (wr_in_rd_valid),
      .wr_in_rd_addr    (wr_in_rd_addr),
      .in_wr_rd_go      (in_wr_rd_go),
      .in_lane_valid_s1 (in_lane_valid_s1),
      .in_lane_s1       (in_lane_s1),
      .in_wr_rd_valid_s1(in_wr_rd_valid_s1),
      .in_wr_rd_bank_s1 (in_wr_rd_bank_s1),
      .in_wr_rd_slot_s1 (in_wr_rd_slot_s1)
  );

  // LANE FIELDS
  mg_addr_t [MG_LANES-1:0] in_add_addr_s1;
  logic [MG_LANES-1:0][MG_BANK_W-1:0] in_add_bank_s1;
  logic [MG_LANES-1:0][PAYLOAD_W-1:0] in_add_payload_s1;
  logic [MG_LANES-1:0][DEST_W-1:0] in_slots_source_s1;
  rsp_hdr_t [MG_LANES-1:0] in_slots_hdr_s1;

  always_comb begin
    for (int l = 0; l < MG_LANES; l++) begin
      in_add_addr_s1[l] = '{
          slot: in_lane_s1[l].chunk.hdr.merge_slot,
          chunk: in_lane_s1[l].chunk.hdr.chunk
      };
      in_add_bank_s1[l] = in_lane_s1[l].bank;
      in_add_payload_s1[l] = in_lane_s1[l].chunk.payload;
      in_slots_source_s1[l] = in_lane_s1[l].chunk.source;
      in_slots_hdr_s1[l] = in_lane_s1[l].chunk.hdr;
    end
  end

  // SLOTS
  logic [MG_LANES-1:0] slots_add_accept_s1;
  logic [MG_LANES-1:0] slots_add_written_s1;
  logic [2:0] slots_stale_drop_s1;
  logic [NUM_TENANTS-1:0] regs_slots_teardown;
  logic [NUM_TENANTS-1:0] slots_tenant_busy;
  logic slots_wr_job_valid;
  mg_job_t slots_wr_job;
  logic wr_slots_job_take;
  logic wr_slots_free_valid;
  logic [MSLOT_W-1:0] wr_slots_free_slot;
  logic slots_ab_valid;
  mg_abort_info_t slots_ab_info;
  logic ab_slots_take;
  logic ab_slots_free_valid;
  logic [MSLOT_W-1:0] ab_slots_free_slot;
  logic slots_det_start_valid;
  logic [TENANT_W-1:0] slots_det_start_tenant;
  logic [MSLOT_W-1:0] slots_det_start_slot;
  logic [CHUNK_W-1:0] slots_det_start_last_chunk;
  logic slots_det_end_valid;
  logic [TENANT_W-1:0] slots_det_end_tenant;
  logic [MSLOT_W-1:0] slots_det_end_slot;
  logic [MERGE_SLOTS-1:0] slots_det_cancel;
  logic det_slots_pop_valid;
  logic [MSLOT_W-1:0] det_slots_pop_slot;
  logic det_slots_pop_done;
  logic [MG_LANES-1:0] det_slots_match_s1;
  logic [MG_LANES-1:0] slots_det_take_s1;
  logic [MG_LANES-1:0] slots_det_last_s1;

  always_comb begin
    for (int t = 0; t < NUM_TENANTS; t++) begin
      regs_slots_teardown[t] = regs_tenant_cfg[t].teardown;
    end
  end

  cnmp_host_mg_slots u_slots (
      .clk                  (clk),
      .rst_n                (rst_n),
      .regs_slots_teardown  (regs_slots_teardown),
      .slots_tenant_busy    (slots_tenant_busy),
      .mg_sp_slot_valid     (mg_sp_slot_valid),
      .mg_sp_slot           (mg_sp_slot),
      .mg_sp_gen            (mg_sp_gen),
      .sp_mg_slot_take      (sp_mg_slot_take),
      .sp_mg_bag_start_valid(sp_mg_bag_start_valid),
      .sp_mg_bag_start      (sp_mg_bag_start),
      .sp_mg_bag_end_valid  (sp_mg_bag_end_valid),
      .sp_mg_bag_end        (sp_mg_bag_end),
      .mg_sp_release_valid  (mg_sp_release_valid),
      .mg_sp_release_tenant (mg_sp_release_tenant),
      .mg_sp_stop_valid     (mg_sp_stop_valid),
      .mg_sp_stop_tenant    (mg_sp_stop_tenant),
      .mg_sp_stop_slot      (mg_sp_stop_slot),
      .slots_det_start_valid (slots_det_start_valid),
      .slots_det_start_tenant(slots_det_start_tenant),
      .slots_det_start_slot  (slots_det_start_slot),
      .slots_det_start_last_chunk(slots_det_start_last_chunk),
      .slots_det_end_valid   (slots_det_end_valid),
      .slots_det_end_tenant  (slots_det_end_tenant),
      .slots_det_end_slot    (slots_det_end_slot),
      .slots_det_cancel      (slots_det_cancel),
      .det_slots_pop_valid   (det_slots_pop_valid),
      .det_slots_pop_slot    (det_slots_pop_slot),
      .det_slots_pop_done    (det_slots_pop_done),
      .det_slots_match_s1    (det_slots_match_s1),
      .slots_det_take_s1     (slots_det_take_s1),
      .slots_det_last_s1     (slots_det_last_s1),
      .in_lane_valid_s1     (in_lane_valid_s1),
      .in_slots_source_s1   (in_slots_source_s1),
      .in_slots_hdr_s1      (in_slots_hdr_s1),
      .slots_add_accept_s1  (slots_add_accept_s1),
      .slots_add_written_s1 (slots_add_written_s1),
      .slots_stale_drop_s1  (slots_stale_drop_s1),
      .cp_mg_timeout_valid  (cp_mg_timeout_valid),
      .cp_mg_timeout        (cp_mg_timeout),
      .mg_cp_timeout_ready  (mg_cp_timeout_ready),
      .slots_wr_job_valid   (slots_wr_job_valid),
      .slots_wr_job         (slots_wr_job),
      .wr_slots_job_take    (wr_slots_job_take),
      .wr_slots_free_valid  (wr_slots_free_valid),
      .wr_slots_free_slot   (wr_slots_free_slot),
      .slots_ab_valid       (slots_ab_valid),
      .slots_ab_info        (slots_ab_info),
      .ab_slots_take        (ab_slots_take),
      .ab_slots_free_valid  (ab_slots_free_valid),
      .ab_slots_free_slot   (ab_slots_free_slot)
  );

  // ORDER TRACE
  logic [NUM_TENANTS-1:0][MG_TRACE_POS_W-1:0] trace_det_wpos;
  logic [NUM_TENANTS-1:0][MG_TRACE_POS_W-1:0] trace_det_wpos_next;
  logic det_trace_rd_valid;
  logic [TENANT_W-1:0] det_trace_rd_tenant;
  logic [MG_TRACE_POS_W-1:0] det_trace_rd_pos;
  mg_trace_entry_t trace_det_rd_entry;

  cnmp_host_mg_trace u_trace (
      .clk                (clk),
      .rst_n              (rst_n),
      .sp_mg_trace_valid  (sp_mg_trace_valid),
      .sp_mg_trace_tenant (sp_mg_trace_tenant),
      .sp_mg_trace_dest   (sp_mg_trace_dest),
      .sp_mg_trace_slot   (sp_mg_trace_slot),
      .trace_det_wpos     (trace_det_wpos),
      .trace_det_wpos_next(trace_det_wpos_next),
      .det_trace_rd_valid (det_trace_rd_valid),
      .det_trace_rd_tenant(det_trace_rd_tenant),
      .det_trace_rd_pos   (det_trace_rd_pos),
      .trace_det_rd_entry (trace_det_rd_entry)
  );

  // DETERMINISTIC ORDER
  cnmp_host_mg_det u_det (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .trace_det_wpos        (trace_det_wpos),
      .trace_det_wpos_next   (trace_det_wpos_next),
      .det_trace_rd_valid    (det_trace_rd_valid),
      .det_trace_rd_tenant   (det_trace_rd_tenant),
      .det_trace_rd_pos      (det_trace_rd_pos),
      .trace_det_rd_entry    (trace_det_rd_entry),
      .mg_sp_trace_full      (mg_sp_trace_full),
      .slots_det_start_valid (slots_det_start_valid),
      .slots_det_start_tenant(slots_det_start_tenant),
      .slots_det_start_slot  (slots_det_start_slot),
      .slots_det_start_last_chunk(slots_det_start_last_chunk),
      .slots_det_end_valid   (slots_det_end_valid),
      .slots_det_end_tenant  (slots_det_end_tenant),
      .slots_det_end_slot    (slots_det_end_slot),
      .slots_det_cancel      (slots_det_cancel),
      .det_slots_pop_valid   (det_slots_pop_valid),
      .det_slots_pop_slot    (det_slots_pop_slot),
      .det_slots_pop_done    (det_slots_pop_done),
      .in_lane_valid_s1      (in_lane_valid_s1),
      .in_slots_source_s1    (in_slots_source_s1),
      .in_slots_hdr_s1       (in_slots_hdr_s1),
      .det_slots_match_s1    (det_slots_match_s1),
      .slots_det_take_s1     (slots_det_take_s1),
      .slots_det_last_s1     (slots_det_last_s1),
      .cp_mg_terms           (cp_mg_terms),
      .mg_cp_term_grant_valid(mg_cp_term_grant_valid),
      .mg_cp_term_grant_dest (mg_cp_term_grant_dest),
      .mg_cp_term_grant_slot (mg_cp_term_grant_slot)
  );

  // ADD LANES
  logic [PAYLOAD_W-1:0] add_wr_rdata_s2;

  cnmp_host_mg_add u_add (
      .clk                 (clk),
      .rst_n               (rst_n),
      .in_lane_valid_s1    (in_lane_valid_s1),
      .in_add_addr_s1      (in_add_addr_s1),
      .in_add_bank_s1      (in_add_bank_s1),
      .in_add_payload_s1   (in_add_payload_s1),
      .slots_add_accept_s1 (slots_add_accept_s1),
      .slots_add_written_s1(slots_add_written_s1),
      .in_wr_rd_valid_s1   (in_wr_rd_valid_s1),
      .in_wr_rd_bank_s1    (in_wr_rd_bank_s1),
      .in_wr_rd_slot_s1    (in_wr_rd_slot_s1),
      .add_wr_rdata_s2     (add_wr_rdata_s2),
      .add_in_busy_valid   (add_in_busy_valid),
      .add_in_busy_addr    (add_in_busy_addr),
      .add_in_wb_block     (add_in_wb_block)
  );

  // WRITER
  logic cpl_wr_valid;
  mg_cpl_req_t cpl_wr_req;
  logic wr_cpl_take;
  logic wr_bag_valid;
  mg_bag_result_t wr_bag;
  logic wr_cpl_done_valid;
  logic [TENANT_W-1:0] wr_cpl_done_tenant;
  logic wr_cpl_done_error;
  logic [NUM_TENANTS-1:0] wr_tenant_busy;

  cnmp_host_mg_writer u_writer (
      .clk                (clk),
      .rst_n              (rst_n),
      .slots_wr_job_valid (slots_wr_job_valid),
      .slots_wr_job       (slots_wr_job),
      .wr_slots_job_take  (wr_slots_job_take),
      .cpl_wr_valid       (cpl_wr_valid),
      .cpl_wr_req         (cpl_wr_req),
      .wr_cpl_take        (wr_cpl_take),
      .wr_slots_free_valid(wr_slots_free_valid),
      .wr_slots_free_slot (wr_slots_free_slot),
      .wr_in_rd_valid     (wr_in_rd_valid),
      .wr_in_rd_addr      (wr_in_rd_addr),
      .in_wr_rd_go        (in_wr_rd_go),
      .add_wr_rdata_s2    (add_wr_rdata_s2),
      .m_axi_awid         (m_axi_awid),
      .m_axi_awaddr       (m_axi_awaddr),
      .m_axi_awlen        (m_axi_awlen),
      .m_axi_awsize       (m_axi_awsize),
      .m_axi_awburst      (m_axi_awburst),
      .m_axi_awvalid      (m_axi_awvalid),
      .m_axi_awready      (m_axi_awready),
      .m_axi_wdata        (m_axi_wdata),
      .m_axi_wstrb        (m_axi_wstrb),
      .m_axi_wlast        (m_axi_wlast),
      .m_axi_wvalid       (m_axi_wvalid),
      .m_axi_wready       (m_axi_wready),
      .m_axi_bid          (m_axi_bid),
      .m_axi_bresp        (m_axi_bresp),
      .m_axi_bvalid       (m_axi_bvalid),
      .m_axi_bready       (m_axi_bready),
      .wr_bag_valid       (wr_bag_valid),
      .wr_bag             (wr_bag),
      .wr_cpl_done_valid  (wr_cpl_done_valid),
      .wr_cpl_done_tenant (wr_cpl_done_tenant),
      .wr_cpl_done_error  (wr_cpl_done_error),
      .wr_tenant_busy     (wr_tenant_busy)
  );

  // ABORTS
  logic mg_ab_hold;
  logic ab_bag_valid;
  mg_bag_result_t ab_bag;

  // The abort finish shares the release, bag count and error log with the writer and waits
  // for a cycle in which the writer uses none of them.
  assign mg_ab_hold = wr_slots_free_valid || wr_bag_valid || (wr_cpl_done_valid && wr_cpl_done_error);

  cnmp_host_mg_abort u_abort (
      .clk                (clk),
      .rst_n              (rst_n),
      .slots_ab_valid     (slots_ab_valid),
      .slots_ab_info      (slots_ab_info),
      .ab_slots_take      (ab_slots_take),
      .ab_slots_free_valid(ab_slots_free_valid),
      .ab_slots_free_slot (ab_slots_free_slot),
      .mg_cp_abort_valid  (mg_cp_abort_valid),
      .mg_cp_abort        (mg_cp_abort),
      .cp_mg_abort_ack    (cp_mg_abort_ack),
      .mg_ab_hold         (mg_ab_hold),
      .ab_bag_valid       (ab_bag_valid),
      .ab_bag             (ab_bag)
  );

  // COMPLETIONS
  logic mg_cpl_bag_valid;
  mg_bag_result_t mg_cpl_bag;
  logic [NUM_TENANTS-1:0] cpl_tenant_busy;

  assign mg_cpl_bag_valid = wr_bag_valid || ab_bag_valid;
  assign mg_cpl_bag = wr_bag_valid ? wr_bag : ab_bag;

  cnmp_host_mg_cpl u_cpl (
      .clk                  (clk),
      .rst_n                (rst_n),
      .regs_tenant_cfg      (regs_tenant_cfg),
      .sp_mg_desc_valid     (sp_mg_desc_valid),
      .sp_mg_desc           (sp_mg_desc),
      .mg_cpl_bag_valid     (mg_cpl_bag_valid),
      .mg_cpl_bag           (mg_cpl_bag),
      .cpl_wr_valid         (cpl_wr_valid),
      .cpl_wr_req           (cpl_wr_req),
      .wr_cpl_take          (wr_cpl_take),
      .wr_cpl_done_valid    (wr_cpl_done_valid),
      .wr_cpl_done_tenant   (wr_cpl_done_tenant),
      .mg_regs_cq_tail      (mg_regs_cq_tail),
      .mg_regs_cpl_valid    (mg_regs_cpl_valid),
      .mg_regs_cpl_tenant   (mg_regs_cpl_tenant),
      .mg_regs_unsent_valid (mg_regs_unsent_valid),
      .mg_regs_unsent_tenant(mg_regs_unsent_tenant),
      .mg_regs_unsent_bags  (mg_regs_unsent_bags),
      .mg_regs_unsent_cause (mg_regs_unsent_cause),
      .cpl_tenant_busy      (cpl_tenant_busy)
  );

  // REGISTER EVENTS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mg_regs_bag_done_valid <= 1'b0;
      mg_regs_bag_abort_valid <= 1'b0;
      mg_regs_bag_tenant <= '0;
      mg_regs_err_valid <= 1'b0;
      mg_regs_err <= '0;
      mg_regs_stale_drop <= '0;
      mg_regs_tenant_idle <= '1;
    end else begin
      mg_regs_bag_done_valid  <= mg_cpl_bag_valid && mg_cpl_bag.written;
      mg_regs_bag_abort_valid <= mg_cpl_bag_valid && !mg_cpl_bag.written;
      if (mg_cpl_bag_valid) begin
        mg_regs_bag_tenant <= mg_cpl_bag.tenant;
      end
      mg_regs_err_valid <= (mg_cpl_bag_valid && !mg_cpl_bag.written) ||
          (wr_cpl_done_valid && wr_cpl_done_error);
      if (mg_cpl_bag_valid) begin
        mg_regs_err <= '{
            tenant: mg_cpl_bag.tenant,
            cause: mg_cpl_bag.cause,
            merge_slot: mg_cpl_bag.slot,
            bag: mg_cpl_bag.bag,
            bag_valid: 1'b1,
            desc_valid: 1'b1,
            desc_slot: mg_cpl_bag.desc_slot,
            desc_index: '0,
            dest_valid: mg_cpl_bag.dest_valid,
            dest: mg_cpl_bag.dest
        };
      end else if (wr_cpl_done_valid) begin
        mg_regs_err <= '{
            tenant: wr_cpl_done_tenant,
            cause: CAUSE_AXI_WR,
            merge_slot: '0,
            bag: '0,
            bag_valid: 1'b0,
            desc_valid: 1'b0,
            desc_slot: 1'b0,
            desc_index: '0,
            dest_valid: 1'b0,
            dest: '0
        };
      end
      mg_regs_stale_drop  <= slots_stale_drop_s1;
      mg_regs_tenant_idle <= ~(slots_tenant_busy | wr_tenant_busy | cpl_tenant_busy);
    end
  end

  // COMPLETIONS POSTED
  assign mg_df_cpl_valid  = wr_cpl_done_valid;
  assign mg_df_cpl_tenant = wr_cpl_done_tenant;

endmodule
