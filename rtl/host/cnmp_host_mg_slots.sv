// Merge slot state, free list, chunk tag check and slot hand-off to the writer and abort.
module cnmp_host_mg_slots
  import cnmp_pkg::*;
  import cnmp_host_mg_pkg::*;
#(
    localparam int ChanIdxWidth = $clog2(NUM_CHANNELS),
    localparam int InUseWidth   = MSLOT_W + 1
) (
    input logic clk,
    input logic rst_n,

    // TENANTS
    input  logic [NUM_TENANTS-1:0] regs_slots_teardown,
    output logic [NUM_TENANTS-1:0] slots_tenant_busy,

    // SPLITTER
    output logic                      mg_sp_slot_valid,
    output logic       [ MSLOT_W-1:0] mg_sp_slot,
    output logic       [   GEN_W-1:0] mg_sp_gen,
    input  logic                      sp_mg_slot_take,
    input  logic                      sp_mg_bag_start_valid,
    // verilator lint_off UNUSEDSIGNAL
    // The generation of a start is the one offered, which the bound checker compares.
    input  bag_start_t                sp_mg_bag_start,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                      sp_mg_bag_end_valid,
    input  bag_end_t                  sp_mg_bag_end,
    output logic                      mg_sp_release_valid,
    output logic       [TENANT_W-1:0] mg_sp_release_tenant,
    output logic                      mg_sp_stop_valid,
    output logic       [TENANT_W-1:0] mg_sp_stop_tenant,
    output logic       [ MSLOT_W-1:0] mg_sp_stop_slot,

    // DETERMINISTIC ORDER
    output logic                   slots_det_start_valid,
    output logic [   TENANT_W-1:0] slots_det_start_tenant,
    output logic [    MSLOT_W-1:0] slots_det_start_slot,
    output logic [    CHUNK_W-1:0] slots_det_start_last_chunk,
    output logic                   slots_det_end_valid,
    output logic [   TENANT_W-1:0] slots_det_end_tenant,
    output logic [    MSLOT_W-1:0] slots_det_end_slot,
    output logic [MERGE_SLOTS-1:0] slots_det_cancel,
    input  logic                   det_slots_pop_valid,
    input  logic [    MSLOT_W-1:0] det_slots_pop_slot,
    input  logic                   det_slots_pop_done,
    input  logic [   MG_LANES-1:0] det_slots_match_s1,
    output logic [   MG_LANES-1:0] slots_det_take_s1,
    output logic [   MG_LANES-1:0] slots_det_last_s1,

    // LANES, s1
    input  logic     [MG_LANES-1:0]             in_lane_valid_s1,
    input  logic     [MG_LANES-1:0][DEST_W-1:0] in_slots_source_s1,
    // verilator lint_off UNUSEDSIGNAL
    // Rank id, rank slot and the high bits of the term number are not part of the tag check.
    input  rsp_hdr_t [MG_LANES-1:0]             in_slots_hdr_s1,
    // verilator lint_on UNUSEDSIGNAL
    output logic     [MG_LANES-1:0]             slots_add_accept_s1,
    output logic     [MG_LANES-1:0]             slots_add_written_s1,
    output logic     [         2:0]             slots_stale_drop_s1,

    // TIMEOUT REPORTS
    input  logic               [NUM_CHANNELS-1:0] cp_mg_timeout_valid,
    input  host_abort_report_t [NUM_CHANNELS-1:0] cp_mg_timeout,
    output logic               [NUM_CHANNELS-1:0] mg_cp_timeout_ready,

    // WRITER
    output logic                  slots_wr_job_valid,
    output mg_job_t               slots_wr_job,
    input  logic                  wr_slots_job_take,
    input  logic                  wr_slots_free_valid,
    input  logic    [MSLOT_W-1:0] wr_slots_free_slot,

    // ABORT
    output logic                         slots_ab_valid,
    output mg_abort_info_t               slots_ab_info,
    input  logic                         ab_slots_take,
    input  logic                         ab_slots_free_valid,
    input  logic           [MSLOT_W-1:0] ab_slots_free_slot
);

  // SLOT TABLE
  // Events and lookups reach a slot through one-hot selects, and a read port is the OR of the
  // gated outputs of every slot, taken per group first. The groups have equal parameters, so
  // synthesis maps one group and one slot instead of a 256-way multiplexer per lookup.
  logic [MERGE_SLOTS-1:0] start_hit;
  logic [MERGE_SLOTS-1:0] end_hit;
  logic [MERGE_SLOTS-1:0] end_select;
  logic [MERGE_SLOTS-1:0][MG_LANES-1:0] lane_select;
  logic [MERGE_SLOTS-1:0] report_select;
  logic [MERGE_SLOTS-1:0] free_hit;
  logic [MERGE_SLOTS-1:0] freed_select;
  logic [MERGE_SLOTS-1:0] pick_hit;
  logic [MERGE_SLOTS-1:0] job_select;
  logic [MERGE_SLOTS-1:0] abort_pick_hit;
  logic [MERGE_SLOTS-1:0] abort_select;
  logic [MERGE_SLOTS-1:0] pop_hit;
  mg_slot_info_t start_info;
  mg_slot_lane_t [MG_LANES-1:0] lane;
  mg_slot_report_t report;
  logic [NUM_TENANTS-1:0] teardown_q;

  logic [MG_GROUPS-1:0] group_end_det;
  logic [MG_GROUPS-1:0][TENANT_W-1:0] group_end_tenant;
  logic [MG_GROUPS-1:0][MG_LANES-1:0] group_lane_take;
  logic [MG_GROUPS-1:0][MG_LANES-1:0] group_lane_det;
  logic [MG_GROUPS-1:0][MG_LANES-1:0] group_lane_last;
  logic [MG_GROUPS-1:0][MG_LANES-1:0] group_lane_written;
  logic [MG_GROUPS-1:0][GEN_W-1:0] group_offer_gen;
  logic [MG_GROUPS-1:0][TENANT_W-1:0] group_freed_tenant;
  logic [MG_GROUPS-1:0] group_job_empty;
  mg_slot_info_t [MG_GROUPS-1:0] group_job_info;
  logic [MG_GROUPS-1:0][GEN_W-1:0] group_abort_gen;
  logic [MG_GROUPS-1:0][NUM_DEST-1:0] group_abort_unread;
  logic [MG_GROUPS-1:0][CAUSE_W-1:0] group_abort_cause;
  logic [MG_GROUPS-1:0] group_abort_dest_valid;
  logic [MG_GROUPS-1:0][DEST_W-1:0] group_abort_dest;
  mg_slot_info_t [MG_GROUPS-1:0] group_abort_info;
  logic [MG_GROUPS-1:0][TENANT_W-1:0] group_stop_tenant;
  logic [MERGE_SLOTS-1:0] slot_write_req;
  logic [MERGE_SLOTS-1:0] slot_aborting;
  logic [MERGE_SLOTS-1:0] slot_stop;
  logic [MERGE_SLOTS-1:0] slot_stop_send;
  logic [MERGE_SLOTS-1:0] slot_det_hold;

  logic [MERGE_SLOTS-1:0] free_grant;
  logic [MERGE_SLOTS-1:0] write_grant;
  logic [MERGE_SLOTS-1:0] abort_grant;
  logic [MERGE_SLOTS-1:0] stop_grant;

  for (genvar g = 0; g < MG_GROUPS; g++) begin : g_group
    localparam int Base = g * MG_GROUP_SLOTS;

    cnmp_host_mg_slot_group u_group (
        .clk                 (clk),
        .rst_n               (rst_n),
        .in_start            (start_hit[Base+:MG_GROUP_SLOTS]),
        .in_start_info       (start_info),
        .in_end              (end_hit[Base+:MG_GROUP_SLOTS]),
        .in_end_select       (end_select[Base+:MG_GROUP_SLOTS]),
        .in_end_record       (sp_mg_bag_end),
        .out_end_det         (group_end_det[g]),
        .out_end_tenant      (group_end_tenant[g]),
        .in_lane_select      (lane_select[Base+:MG_GROUP_SLOTS]),
        .in_lane             (lane),
        .out_lane_take       (group_lane_take[g]),
        .out_lane_det        (group_lane_det[g]),
        .out_lane_last       (group_lane_last[g]),
        .out_lane_written    (group_lane_written[g]),
        .in_report_select    (report_select[Base+:MG_GROUP_SLOTS]),
        .in_report           (report),
        .in_teardown         (teardown_q),
        .in_offer_select     (free_grant[Base+:MG_GROUP_SLOTS]),
        .out_offer_gen       (group_offer_gen[g]),
        .in_free             (free_hit[Base+:MG_GROUP_SLOTS]),
        .in_freed_select     (freed_select[Base+:MG_GROUP_SLOTS]),
        .out_freed_tenant    (group_freed_tenant[g]),
        .out_write_req       (slot_write_req[Base+:MG_GROUP_SLOTS]),
        .in_write_pick       (pick_hit[Base+:MG_GROUP_SLOTS]),
        .in_job_select       (job_select[Base+:MG_GROUP_SLOTS]),
        .out_job_empty       (group_job_empty[g]),
        .out_job_info        (group_job_info[g]),
        .out_aborting        (slot_aborting[Base+:MG_GROUP_SLOTS]),
        .in_abort_pick       (abort_pick_hit[Base+:MG_GROUP_SLOTS]),
        .in_abort_select     (abort_select[Base+:MG_GROUP_SLOTS]),
        .out_abort_gen       (group_abort_gen[g]),
        .out_abort_unread    (group_abort_unread[g]),
        .out_abort_cause     (group_abort_cause[g]),
        .out_abort_dest_valid(group_abort_dest_valid[g]),
        .out_abort_dest      (group_abort_dest[g]),
        .out_abort_info      (group_abort_info[g]),
        .out_stop            (slot_stop[Base+:MG_GROUP_SLOTS]),
        .out_stop_send       (slot_stop_send[Base+:MG_GROUP_SLOTS]),
        .in_stop_grant       (stop_grant[Base+:MG_GROUP_SLOTS]),
        .out_stop_tenant     (group_stop_tenant[g]),
        .out_det_hold        (slot_det_hold[Base+:MG_GROUP_SLOTS]),
        .in_pop              (pop_hit[Base+:MG_GROUP_SLOTS]),
        .in_pop_done         (det_slots_pop_done)
    );
  end

  // FREE LIST
  // The offered slot is held out of free_q, so a take loads the next offer in the same cycle.
  logic [MERGE_SLOTS-1:0] free_q;
  logic [MSLOT_W-1:0] free_idx;
  logic free_any;
  logic offer_load;
  logic offer_valid_q;
  logic [MSLOT_W-1:0] offer_slot_q;
  logic [GEN_W-1:0] offer_gen_q;
  logic [GEN_W-1:0] offer_gen;

  cnmp_arb_rr #(
      .N(MERGE_SLOTS)
  ) u_free_arb (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_req       (free_q),
      .in_advance   (offer_load),
      .out_grant    (free_grant),
      .out_grant_idx(free_idx),
      .out_valid    (free_any)
  );

  assign offer_load = (!offer_valid_q || sp_mg_slot_take) && free_any;

  always_comb begin
    offer_gen = '0;
    for (int g = 0; g < MG_GROUPS; g++) begin
      offer_gen = offer_gen | group_offer_gen[g];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_valid_q <= 1'b0;
    end else if (!offer_valid_q || sp_mg_slot_take) begin
      offer_valid_q <= free_any;
    end
  end

  always_ff @(posedge clk) begin
    if (offer_load) begin
      offer_slot_q <= free_idx;
      offer_gen_q  <= offer_gen;
    end
  end

  assign mg_sp_slot_valid = offer_valid_q;
  assign mg_sp_slot = offer_slot_q;
  assign mg_sp_gen = offer_gen_q;

  // Slots leave free_q when offered and return when freed.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_q <= '1;
    end else begin
      free_q <= (free_q & ~(offer_load ? free_grant : '0)) | free_hit;
    end
  end

  // LANE TAG CHECK, s1
  logic [MG_LANES-1:0] lane_take;
  logic [MG_LANES-1:0] lane_det;
  logic [MG_LANES-1:0] lane_last;
  logic [MG_LANES-1:0] lane_written;

  always_comb begin
    for (int l = 0; l < MG_LANES; l++) begin
      logic source_ok;
      source_ok = in_slots_source_s1[l] < DEST_W'(NUM_DEST);
      lane[l] = '{
          check: in_lane_valid_s1[l] && source_ok && in_slots_hdr_s1[l].rsp_type == RSP_CHUNK,
          source: source_ok ? in_slots_source_s1[l] : '0,
          tenant: in_slots_hdr_s1[l].tenant,
          gen: in_slots_hdr_s1[l].gen,
          term: in_slots_hdr_s1[l].term,
          chunk: in_slots_hdr_s1[l].chunk,
          term_seq: in_slots_hdr_s1[l].term_seq[CHUNK_W-1:0],
          det_match: det_slots_match_s1[l],
          error: in_slots_hdr_s1[l].error,
          cause: cause_e'(in_slots_hdr_s1[l].cause)
      };
    end
  end

  always_comb begin
    lane_take = '0;
    lane_det = '0;
    lane_last = '0;
    lane_written = '0;
    for (int g = 0; g < MG_GROUPS; g++) begin
      lane_take = lane_take | group_lane_take[g];
      lane_det = lane_det | group_lane_det[g];
      lane_last = lane_last | group_lane_last[g];
      lane_written = lane_written | group_lane_written[g];
    end
  end

  always_comb begin
    slots_stale_drop_s1 = '0;
    for (int l = 0; l < MG_LANES; l++) begin
      slots_det_take_s1[l] = lane_det[l];
      slots_det_last_s1[l] = lane_last[l];
      slots_add_accept_s1[l] = lane_take[l] && !in_slots_hdr_s1[l].error;
      slots_add_written_s1[l] = lane_written[l];
      if (in_lane_valid_s1[l] && !lane_take[l]) begin
        slots_stale_drop_s1 = slots_stale_drop_s1 + 1'b1;
      end
    end
  end

  // TIMEOUT REPORTS
  // One report is taken per cycle and checked in the next against the slot as it then is.
  logic [NUM_CHANNELS-1:0] report_grant;
  logic [ChanIdxWidth-1:0] report_idx;
  logic report_any;
  logic report_valid_q;
  host_abort_report_t report_q;

  cnmp_arb_rr #(
      .N(NUM_CHANNELS)
  ) u_report_arb (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_req       (cp_mg_timeout_valid),
      .in_advance   (report_any),
      .out_grant    (report_grant),
      .out_grant_idx(report_idx),
      .out_valid    (report_any)
  );

  assign mg_cp_timeout_ready = report_grant;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      report_valid_q <= 1'b0;
    end else begin
      report_valid_q <= report_any;
    end
  end

  always_ff @(posedge clk) begin
    if (report_any) begin
      report_q <= cp_mg_timeout[report_idx];
    end
  end

  always_comb begin
    logic source_ok;
    source_ok = report_q.source < DEST_W'(NUM_DEST);
    report = '{
        check: report_valid_q && source_ok,
        source: source_ok ? report_q.source : '0,
        tenant: report_q.tenant,
        gen: report_q.gen,
        cause: report_q.cause
    };
  end

  // WRITER AND ABORT PICKS
  logic [MSLOT_W-1:0] write_idx;
  logic write_any;
  logic pick_load;
  logic pick_valid_q;
  logic [MSLOT_W-1:0] pick_slot_q;
  logic [MERGE_SLOTS-1:0] abort_req;
  logic [MSLOT_W-1:0] abort_idx;
  logic abort_any;
  logic abort_load;
  logic abort_valid_q;
  logic [MSLOT_W-1:0] abort_slot_q;

  assign abort_req = slot_aborting & ~slot_det_hold;

  cnmp_arb_rr #(
      .N(MERGE_SLOTS)
  ) u_write_arb (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_req       (slot_write_req),
      .in_advance   (pick_load),
      .out_grant    (write_grant),
      .out_grant_idx(write_idx),
      .out_valid    (write_any)
  );

  cnmp_arb_rr #(
      .N(MERGE_SLOTS)
  ) u_abort_arb (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_req       (abort_req),
      .in_advance   (abort_load),
      .out_grant    (abort_grant),
      .out_grant_idx(abort_idx),
      .out_valid    (abort_any)
  );

  assign pick_load  = (!pick_valid_q || wr_slots_job_take) && write_any;
  assign abort_load = (!abort_valid_q || ab_slots_take) && abort_any;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_valid_q  <= 1'b0;
      abort_valid_q <= 1'b0;
    end else begin
      if (!pick_valid_q || wr_slots_job_take) begin
        pick_valid_q <= write_any;
      end
      if (!abort_valid_q || ab_slots_take) begin
        abort_valid_q <= abort_any;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pick_load) begin
      pick_slot_q <= write_idx;
    end
    if (abort_load) begin
      abort_slot_q <= abort_idx;
    end
  end

  // Job and abort records
  logic job_empty;
  mg_slot_info_t job_info;
  logic [GEN_W-1:0] abort_gen;
  logic [NUM_DEST-1:0] abort_unread;
  logic [CAUSE_W-1:0] abort_cause;
  logic abort_dest_valid;
  logic [DEST_W-1:0] abort_dest;
  mg_slot_info_t abort_info;

  always_comb begin
    job_empty = 1'b0;
    job_info = '0;
    abort_gen = '0;
    abort_unread = '0;
    abort_cause = '0;
    abort_dest_valid = 1'b0;
    abort_dest = '0;
    abort_info = '0;
    for (int g = 0; g < MG_GROUPS; g++) begin
      job_empty = job_empty | group_job_empty[g];
      job_info = job_info | group_job_info[g];
      abort_gen = abort_gen | group_abort_gen[g];
      abort_unread = abort_unread | group_abort_unread[g];
      abort_cause = abort_cause | group_abort_cause[g];
      abort_dest_valid = abort_dest_valid | group_abort_dest_valid[g];
      abort_dest = abort_dest | group_abort_dest[g];
      abort_info = abort_info | group_abort_info[g];
    end
  end

  assign slots_wr_job_valid = pick_valid_q;
  assign slots_wr_job = '{slot: pick_slot_q, empty: job_empty, info: job_info};

  assign slots_ab_valid = abort_valid_q;
  assign slots_ab_info = '{
          slot: abort_slot_q,
          gen: abort_gen,
          unread: abort_unread,
          cause: cause_e'(abort_cause),
          dest_valid: abort_dest_valid,
          dest: abort_dest,
          info: abort_info
      };

  // EVENTS
  // The abort unit yields to a writer free, so at most one slot is freed per cycle.
  logic [MSLOT_W-1:0] freed_slot;
  logic freed;

  assign freed = wr_slots_free_valid || ab_slots_free_valid;
  assign freed_slot = wr_slots_free_valid ? wr_slots_free_slot : ab_slots_free_slot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      teardown_q <= '0;
    end else begin
      teardown_q <= regs_slots_teardown;
    end
  end

  always_comb begin
    for (int s = 0; s < MERGE_SLOTS; s++) begin
      start_hit[s] = sp_mg_bag_start_valid && int'(sp_mg_bag_start.merge_slot) == s;
      end_select[s] = int'(sp_mg_bag_end.merge_slot) == s;
      end_hit[s] = sp_mg_bag_end_valid && end_select[s];
      for (int l = 0; l < MG_LANES; l++) begin
        lane_select[s][l] = int'(in_slots_hdr_s1[l].merge_slot) == s;
      end
      report_select[s] = int'(report_q.merge_slot) == s;
      free_hit[s] = (wr_slots_free_valid && int'(wr_slots_free_slot) == s) ||
          (ab_slots_free_valid && int'(ab_slots_free_slot) == s);
      freed_select[s] = int'(freed_slot) == s;
      pick_hit[s] = pick_load && write_grant[s];
      job_select[s] = int'(pick_slot_q) == s;
      abort_pick_hit[s] = abort_load && abort_grant[s];
      abort_select[s] = int'(abort_slot_q) == s;
      pop_hit[s] = det_slots_pop_valid && int'(det_slots_pop_slot) == s;
    end
  end

  // BAG RECORDS
  assign start_info = '{
          tenant: sp_mg_bag_start.tenant,
          desc_slot: sp_mg_bag_start.desc_slot,
          det: sp_mg_bag_start.det,
          op: sp_mg_bag_start.op,
          length: sp_mg_bag_start.length,
          bag: sp_mg_bag_start.bag[15:0],
          last_chunk: CHUNK_W'((sp_mg_bag_start.dim >> 4) - 1'b1),
          out_line: sp_mg_bag_start.out_addr[AXI_ADDR_W-1:6]
      };

  // DETERMINISTIC BAGS
  logic [MSLOT_W-1:0] stop_idx;
  logic stop_any;
  logic [TENANT_W-1:0] stop_tenant;
  logic [TENANT_W-1:0] end_tenant;

  cnmp_arb_rr #(
      .N(MERGE_SLOTS)
  ) u_stop_arb (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_req       (slot_stop_send),
      .in_advance   (stop_any),
      .out_grant    (stop_grant),
      .out_grant_idx(stop_idx),
      .out_valid    (stop_any)
  );

  always_comb begin
    stop_tenant = '0;
    end_tenant  = '0;
    for (int g = 0; g < MG_GROUPS; g++) begin
      stop_tenant = stop_tenant | group_stop_tenant[g];
      end_tenant  = end_tenant | group_end_tenant[g];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mg_sp_stop_valid  <= 1'b0;
      mg_sp_stop_tenant <= '0;
      mg_sp_stop_slot   <= '0;
    end else begin
      mg_sp_stop_valid <= stop_any;
      if (stop_any) begin
        mg_sp_stop_tenant <= stop_tenant;
        mg_sp_stop_slot   <= stop_idx;
      end
    end
  end

  assign slots_det_cancel = slot_stop | slot_aborting;

  assign slots_det_start_valid = sp_mg_bag_start_valid && sp_mg_bag_start.det;
  assign slots_det_start_tenant = sp_mg_bag_start.tenant;
  assign slots_det_start_slot = sp_mg_bag_start.merge_slot;
  assign slots_det_start_last_chunk = start_info.last_chunk;
  assign slots_det_end_valid = group_end_det != '0;
  assign slots_det_end_tenant = end_tenant;
  assign slots_det_end_slot = sp_mg_bag_end.merge_slot;

  // RELEASES AND TENANT USE
  logic [TENANT_W-1:0] freed_tenant;
  logic [NUM_TENANTS-1:0][InUseWidth-1:0] in_use_q;

  always_comb begin
    freed_tenant = '0;
    for (int g = 0; g < MG_GROUPS; g++) begin
      freed_tenant = freed_tenant | group_freed_tenant[g];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mg_sp_release_valid <= 1'b0;
      mg_sp_release_tenant <= '0;
      in_use_q <= '0;
    end else begin
      mg_sp_release_valid <= freed;
      if (freed) begin
        mg_sp_release_tenant <= freed_tenant;
      end
      for (int t = 0; t < NUM_TENANTS; t++) begin
        logic up;
        logic down;
        up   = sp_mg_bag_start_valid && int'(sp_mg_bag_start.tenant) == t;
        down = freed && int'(freed_tenant) == t;
        if (up && !down) begin
          in_use_q[t] <= in_use_q[t] + 1'b1;
        end else if (down && !up) begin
          in_use_q[t] <= in_use_q[t] - 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int t = 0; t < NUM_TENANTS; t++) begin
      slots_tenant_busy[t] = in_use_q[t] != '0;
    end
  end

endmodule
