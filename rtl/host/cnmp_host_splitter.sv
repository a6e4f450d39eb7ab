// Host bag splitter: tenant selection, interleave mapping, packet boundaries and credits.
module cnmp_host_splitter
  import cnmp_pkg::*;
  import cnmp_host_sp_pkg::*;
#(
    localparam int TraceLanes = 4
) (
    input logic clk,
    input logic rst_n,

    // CONFIGURATION AND STATUS
    // verilator lint_off UNUSEDSIGNAL
    // Global control does not reach the splitter.
    input  host_cfg_t                              regs_cfg,
    // verilator lint_on UNUSEDSIGNAL
    input  host_tenant_cfg_t [    NUM_TENANTS-1:0] regs_tenant_cfg,
    input  pattern_entry_t   [PATTERN_ENTRIES-1:0] regs_pattern,
    input  host_table_t      [     NUM_TABLES-1:0] regs_tables,
    output logic             [    NUM_TENANTS-1:0] sp_regs_tenant_idle,

    // DESCRIPTOR FETCH
    input  logic       [NUM_TENANTS-1:0] df_sp_item_valid,
    input  host_item_t [NUM_TENANTS-1:0] df_sp_item,
    output logic       [NUM_TENANTS-1:0] sp_df_item_pop,

    // CHANNEL PORTS
    output logic        [NUM_CHANNELS-1:0]                        sp_cp_valid,
    output host_entry_t [NUM_CHANNELS-1:0]                        sp_cp_entry,
    input  logic        [NUM_CHANNELS-1:0]                        cp_sp_ready,
    input  logic        [NUM_CHANNELS-1:0]                        cp_sp_credit_valid,
    input  logic        [NUM_CHANNELS-1:0]                        cp_sp_credit_rank,
    input  logic        [NUM_CHANNELS-1:0][         TENANT_W-1:0] cp_sp_credit_tenant,
    input  logic        [NUM_CHANNELS-1:0][         CREDIT_W-1:0] cp_sp_credit_count,
    input  logic        [NUM_CHANNELS-1:0]                        cp_sp_slot_free_valid,
    input  logic        [NUM_CHANNELS-1:0]                        cp_sp_slot_free_rank,
    input  logic        [NUM_CHANNELS-1:0][          RSLOT_W-1:0] cp_sp_slot_free_slot,
    input  logic        [NUM_CHANNELS-1:0][         TENANT_W-1:0] cp_sp_slot_free_tenant,
    input  logic        [NUM_CHANNELS-1:0][RANKS_PER_CHANNEL-1:0] cp_sp_link_up,

    // MERGE
    input  logic                                        mg_sp_slot_valid,
    input  logic        [    MSLOT_W-1:0]               mg_sp_slot,
    input  logic        [      GEN_W-1:0]               mg_sp_gen,
    output logic                                        sp_mg_slot_take,
    output logic                                        sp_mg_bag_start_valid,
    output bag_start_t                                  sp_mg_bag_start,
    output logic                                        sp_mg_bag_end_valid,
    output bag_end_t                                    sp_mg_bag_end,
    output logic                                        sp_mg_desc_valid,
    output desc_track_t                                 sp_mg_desc,
    input  logic                                        mg_sp_release_valid,
    input  logic        [   TENANT_W-1:0]               mg_sp_release_tenant,
    input  logic                                        mg_sp_stop_valid,
    input  logic        [   TENANT_W-1:0]               mg_sp_stop_tenant,
    input  logic        [    MSLOT_W-1:0]               mg_sp_stop_slot,
    input  logic                                        mg_sp_cpl_valid,
    input  logic        [   TENANT_W-1:0]               mg_sp_cpl_tenant,
    output logic        [ TraceLanes-1:0]               sp_mg_trace_valid,
    output logic        [ TraceLanes-1:0][TENANT_W-1:0] sp_mg_trace_tenant,
    output logic        [ TraceLanes-1:0][  DEST_W-1:0] sp_mg_trace_dest,
    output logic        [ TraceLanes-1:0][ RSLOT_W-1:0] sp_mg_trace_slot,
    input  logic        [NUM_TENANTS-1:0]               mg_sp_trace_full,

    // ERROR LOG
    output logic                sp_regs_desc_valid,
    output logic [TENANT_W-1:0] sp_regs_desc_tenant,
    output logic                sp_regs_desc_slot,
    output logic [        31:0] sp_regs_desc_index
);

  localparam int QueuedWidth = $clog2(NUM_CHANNELS * SP_QUEUE_DEPTH + 1);

  logic pipe_advance;
  logic sel_map_valid_s1;
  sp_sel_item_t sel_map_item_s1;
  logic map_pack_valid_s4;
  sp_commit_item_t map_pack_item_s4;

  logic sel_slots_reserve_valid;
  logic [TENANT_W-1:0] sel_slots_reserve_tenant;
  logic sel_slots_reserve_rank;
  logic [NUM_DEST-1:0] sel_slots_reserve_mask;
  logic [NUM_TENANTS-1:0][SP_INFLIGHT_W-1:0] sel_slots_inflight;
  logic [NUM_TENANTS-1:0] slots_sel_idx_ok;
  logic [NUM_TENANTS-1:0] slots_sel_bag_ok;
  logic [NUM_TENANTS-1:0] slots_sel_merge_ok;

  logic pack_sel_retire_valid;
  logic [TENANT_W-1:0] pack_sel_retire_tenant;
  logic pack_sel_desc_done_valid;
  logic [TENANT_W-1:0] pack_sel_desc_done_tenant;
  sp_desc_t [NUM_TENANTS-1:0] pack_map_desc;
  logic [NUM_TENANTS-1:0][NUM_DEST-1:0] pack_table_mask;
  logic [NUM_TENANTS-1:0] pack_tenant_busy;
  logic [NUM_TENANTS-1:0] pack_sel_det;
  logic [NUM_TENANTS-1:0] pack_sel_doom;
  logic [NUM_TENANTS-1:0][SP_BAG_SEQ_W-1:0] pack_sel_doom_seq;

  logic pack_slots_valid;
  logic [TENANT_W-1:0] pack_slots_tenant;
  logic [NUM_DEST-1:0] pack_slots_pick_mask;
  logic [NUM_DEST-1:0] pack_slots_credit_mask;
  logic [NUM_DEST-1:0] pack_slots_unreserve_mask;
  logic [NUM_DEST-1:0][RSLOT_W-1:0] slots_pack_pick_slot;
  logic [NUM_DEST-1:0] slots_link_up;
  logic [NUM_DEST-1:0] slots_pack_link_fall;

  sp_push_t [NUM_CHANNELS-1:0][SP_LANES-1:0] pack_queue_push;
  logic [NUM_CHANNELS-1:0][SP_QUEUE_CNT_W-1:0] queue_pack_free;

  logic [NUM_CHANNELS-1:0] queue_pop;
  logic [NUM_TENANTS-1:0][QueuedWidth-1:0] queued_q;

  // TENANT SELECTION
  cnmp_host_sp_sel u_sel (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .regs_tenant_cfg          (regs_tenant_cfg),
      .df_sp_item_valid         (df_sp_item_valid),
      .df_sp_item               (df_sp_item),
      .sp_df_item_pop           (sp_df_item_pop),
      .mg_sp_cpl_valid          (mg_sp_cpl_valid),
      .mg_sp_cpl_tenant         (mg_sp_cpl_tenant),
      .slots_sel_idx_ok         (slots_sel_idx_ok),
      .slots_sel_bag_ok         (slots_sel_bag_ok),
      .slots_sel_merge_ok       (slots_sel_merge_ok),
      .pack_sel_table_mask      (pack_table_mask),
      .pack_sel_det             (pack_sel_det),
      .pack_sel_doom            (pack_sel_doom),
      .pack_sel_doom_seq        (pack_sel_doom_seq),
      .mg_sp_trace_full         (mg_sp_trace_full),
      .sel_slots_reserve_valid  (sel_slots_reserve_valid),
      .sel_slots_reserve_tenant (sel_slots_reserve_tenant),
      .sel_slots_reserve_rank   (sel_slots_reserve_rank),
      .sel_slots_reserve_mask   (sel_slots_reserve_mask),
      .sel_slots_inflight       (sel_slots_inflight),
      .pipe_advance             (pipe_advance),
      .pack_sel_retire_valid    (pack_sel_retire_valid),
      .pack_sel_retire_tenant   (pack_sel_retire_tenant),
      .pack_sel_desc_done_valid (pack_sel_desc_done_valid),
      .pack_sel_desc_done_tenant(pack_sel_desc_done_tenant),
      .sel_map_valid_s1         (sel_map_valid_s1),
      .sel_map_item_s1          (sel_map_item_s1)
  );

  // INTERLEAVE MAP
  cnmp_host_sp_map u_map (
      .clk              (clk),
      .rst_n            (rst_n),
      .regs_pattern     (regs_pattern),
      .regs_tables      (regs_tables),
      .pack_map_desc    (pack_map_desc),
      .pipe_advance     (pipe_advance),
      .sel_map_valid_s1 (sel_map_valid_s1),
      .sel_map_item_s1  (sel_map_item_s1),
      .map_pack_valid_s4(map_pack_valid_s4),
      .map_pack_item_s4 (map_pack_item_s4)
  );

  // RESOURCES
  cnmp_host_sp_slots u_slots (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .regs_tenant_cfg          (regs_tenant_cfg),
      .cp_sp_credit_valid       (cp_sp_credit_valid),
      .cp_sp_credit_rank        (cp_sp_credit_rank),
      .cp_sp_credit_tenant      (cp_sp_credit_tenant),
      .cp_sp_credit_count       (cp_sp_credit_count),
      .cp_sp_slot_free_valid    (cp_sp_slot_free_valid),
      .cp_sp_slot_free_rank     (cp_sp_slot_free_rank),
      .cp_sp_slot_free_slot     (cp_sp_slot_free_slot),
      .cp_sp_slot_free_tenant   (cp_sp_slot_free_tenant),
      .cp_sp_link_up            (cp_sp_link_up),
      .mg_sp_release_valid      (mg_sp_release_valid),
      .mg_sp_release_tenant     (mg_sp_release_tenant),
      .sel_slots_reserve_valid  (sel_slots_reserve_valid),
      .sel_slots_reserve_tenant (sel_slots_reserve_tenant),
      .sel_slots_reserve_rank   (sel_slots_reserve_rank),
      .sel_slots_reserve_mask   (sel_slots_reserve_mask),
      .sel_slots_inflight       (sel_slots_inflight),
      .pack_slots_table_mask    (pack_table_mask),
      .slots_sel_idx_ok         (slots_sel_idx_ok),
      .slots_sel_bag_ok         (slots_sel_bag_ok),
      .slots_sel_merge_ok       (slots_sel_merge_ok),
      .pack_slots_valid         (pack_slots_valid),
      .pack_slots_tenant        (pack_slots_tenant),
      .pack_slots_pick_mask     (pack_slots_pick_mask),
      .pack_slots_credit_mask   (pack_slots_credit_mask),
      .pack_slots_unreserve_mask(pack_slots_unreserve_mask),
      .slots_pack_pick_slot     (slots_pack_pick_slot),
      .slots_link_up            (slots_link_up),
      .slots_pack_link_fall     (slots_pack_link_fall)
  );

  // COMMIT
  cnmp_host_sp_pack u_pack (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .regs_tenant_cfg          (regs_tenant_cfg),
      .map_pack_valid_s4        (map_pack_valid_s4),
      .map_pack_item_s4         (map_pack_item_s4),
      .pipe_advance             (pipe_advance),
      .pack_sel_retire_valid    (pack_sel_retire_valid),
      .pack_sel_retire_tenant   (pack_sel_retire_tenant),
      .pack_sel_desc_done_valid (pack_sel_desc_done_valid),
      .pack_sel_desc_done_tenant(pack_sel_desc_done_tenant),
      .pack_map_desc            (pack_map_desc),
      .pack_table_mask          (pack_table_mask),
      .pack_tenant_busy         (pack_tenant_busy),
      .pack_sel_det             (pack_sel_det),
      .pack_sel_doom            (pack_sel_doom),
      .pack_sel_doom_seq        (pack_sel_doom_seq),
      .pack_slots_valid         (pack_slots_valid),
      .pack_slots_tenant        (pack_slots_tenant),
      .pack_slots_pick_mask     (pack_slots_pick_mask),
      .pack_slots_credit_mask   (pack_slots_credit_mask),
      .pack_slots_unreserve_mask(pack_slots_unreserve_mask),
      .slots_pack_pick_slot     (slots_pack_pick_slot),
      .slots_link_up            (slots_link_up),
      .slots_pack_link_fall     (slots_pack_link_fall),
      .pack_queue_push          (pack_queue_push),
      .queue_pack_free          (queue_pack_free),
      .mg_sp_slot_valid         (mg_sp_slot_valid),
      .mg_sp_slot               (mg_sp_slot),
      .mg_sp_gen                (mg_sp_gen),
      .sp_mg_slot_take          (sp_mg_slot_take),
      .sp_mg_bag_start_valid    (sp_mg_bag_start_valid),
      .sp_mg_bag_start          (sp_mg_bag_start),
      .sp_mg_bag_end_valid      (sp_mg_bag_end_valid),
      .sp_mg_bag_end            (sp_mg_bag_end),
      .sp_mg_desc_valid         (sp_mg_desc_valid),
      .sp_mg_desc               (sp_mg_desc),
      .mg_sp_stop_valid         (mg_sp_stop_valid),
      .mg_sp_stop_tenant        (mg_sp_stop_tenant),
      .mg_sp_stop_slot          (mg_sp_stop_slot),
      .sp_regs_desc_valid       (sp_regs_desc_valid),
      .sp_regs_desc_tenant      (sp_regs_desc_tenant),
      .sp_regs_desc_slot        (sp_regs_desc_slot),
      .sp_regs_desc_index       (sp_regs_desc_index),
      .sp_mg_trace_valid        (sp_mg_trace_valid),
      .sp_mg_trace_tenant       (sp_mg_trace_tenant),
      .sp_mg_trace_dest         (sp_mg_trace_dest),
      .sp_mg_trace_slot         (sp_mg_trace_slot)
  );

  // CHANNEL QUEUES
  // Entries for a rank whose link went down are still passed on, because the channel port
  // discards them and reports the bags they open to the merge.
  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_queue
    cnmp_host_sp_queue u_queue (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_push  (pack_queue_push[c]),
        .out_free (queue_pack_free[c]),
        .out_valid(sp_cp_valid[c]),
        .out_entry(sp_cp_entry[c]),
        .out_ready(cp_sp_ready[c])
    );

    assign queue_pop[c] = sp_cp_valid[c] && cp_sp_ready[c];
  end

  // TENANT IDLE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queued_q <= '0;
    end else begin
      for (int t = 0; t < NUM_TENANTS; t++) begin
        logic [QueuedWidth-1:0] pushed;
        logic [QueuedWidth-1:0] popped;
        pushed = '0;
        popped = '0;
        for (int c = 0; c < NUM_CHANNELS; c++) begin
          for (int l = 0; l < SP_LANES; l++) begin
            if (pack_queue_push[c][l].valid && int'(pack_queue_push[c][l].entry.tenant) == t) begin
              pushed = pushed + 1'b1;
            end
          end
          if (queue_pop[c] && int'(sp_cp_entry[c].tenant) == t) begin
            popped = popped + 1'b1;
          end
        end
        if (pushed != '0 || popped != '0) begin
          queued_q[t] <= queued_q[t] + pushed - popped;
        end
      end
    end
  end

  always_comb begin
    for (int t = 0; t < NUM_TENANTS; t++) begin
      sp_regs_tenant_idle[t] = !pack_tenant_busy[t] && sel_slots_inflight[t] == '0 &&
          queued_q[t] == '0;
    end
  end

endmodule
