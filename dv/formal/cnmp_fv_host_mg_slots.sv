// Formal harness of the merge slot table, read with the small sizes of its sby file.
module cnmp_fv_host_mg_slots
  import cnmp_pkg::*;
  import cnmp_host_mg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic               [NUM_TENANTS-1:0]             regs_slots_teardown,
    input logic                                             sp_mg_slot_take,
    input bag_start_t                                       sp_mg_bag_start,
    input logic                                             sp_mg_bag_end_valid,
    input bag_end_t                                         sp_mg_bag_end,
    input logic                                             det_slots_pop_valid,
    input logic               [    MSLOT_W-1:0]             det_slots_pop_slot,
    input logic                                             det_slots_pop_done,
    input logic               [   MG_LANES-1:0]             det_slots_match_s1,
    input logic               [   MG_LANES-1:0]             in_lane_valid_s1,
    input logic               [   MG_LANES-1:0][DEST_W-1:0] in_slots_source_s1,
    input rsp_hdr_t           [   MG_LANES-1:0]             in_slots_hdr_s1,
    input logic               [NUM_CHANNELS-1:0]            cp_mg_timeout_valid,
    input host_abort_report_t [NUM_CHANNELS-1:0]            cp_mg_timeout,
    input logic                                             wr_slots_job_take,
    input logic                                             wr_slots_free_valid,
    input logic               [    MSLOT_W-1:0]             wr_slots_free_slot,
    input logic                                             ab_slots_take,
    input logic                                             ab_slots_free_valid,
    input logic               [    MSLOT_W-1:0]             ab_slots_free_slot
);

  localparam int UseWidth = GEN_W + 1;  // uses of a slot, one bit past the generation

  // The sby file reads a copy of cnmp_pkg with these sizes, which the proof depends on.
  if (MERGE_SLOTS != 2 || GEN_W != 1 || NUM_TENANTS != 2 || NUM_CHANNELS != 2 || NUM_DEST != 4) begin : g_sizes
    $error("cnmp_fv_host_mg_slots needs the small sizes of host_mg_slots.sby");
  end

  logic [NUM_TENANTS-1:0] slots_tenant_busy;
  logic mg_sp_slot_valid;
  logic [MSLOT_W-1:0] mg_sp_slot;
  logic [GEN_W-1:0] mg_sp_gen;
  logic mg_sp_release_valid;
  logic [TENANT_W-1:0] mg_sp_release_tenant;
  logic mg_sp_stop_valid;
  logic [TENANT_W-1:0] mg_sp_stop_tenant;
  logic [MSLOT_W-1:0] mg_sp_stop_slot;
  logic slots_det_start_valid;
  logic [TENANT_W-1:0] slots_det_start_tenant;
  logic [MSLOT_W-1:0] slots_det_start_slot;
  logic [CHUNK_W-1:0] slots_det_start_last_chunk;
  logic slots_det_end_valid;
  logic [TENANT_W-1:0] slots_det_end_tenant;
  logic [MSLOT_W-1:0] slots_det_end_slot;
  logic [MERGE_SLOTS-1:0] slots_det_cancel;
  logic [MG_LANES-1:0] slots_det_take_s1;
  logic [MG_LANES-1:0] slots_det_last_s1;
  logic [MG_LANES-1:0] slots_add_accept_s1;
  logic [MG_LANES-1:0] slots_add_written_s1;
  logic [2:0] slots_stale_drop_s1;
  logic [NUM_CHANNELS-1:0] mg_cp_timeout_ready;
  logic slots_wr_job_valid;
  mg_job_t slots_wr_job;
  logic slots_ab_valid;
  mg_abort_info_t slots_ab_info;

  cnmp_host_mg_slots u_dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .regs_slots_teardown   (regs_slots_teardown),
      .slots_tenant_busy     (slots_tenant_busy),
      .mg_sp_slot_valid      (mg_sp_slot_valid),
      .mg_sp_slot            (mg_sp_slot),
      .mg_sp_gen             (mg_sp_gen),
      .sp_mg_slot_take       (sp_mg_slot_take),
      .sp_mg_bag_start_valid (sp_mg_slot_take),
      .sp_mg_bag_start       (sp_mg_bag_start),
      .sp_mg_bag_end_valid   (sp_mg_bag_end_valid),
      .sp_mg_bag_end         (sp_mg_bag_end),
      .mg_sp_release_valid   (mg_sp_release_valid),
      .mg_sp_release_tenant  (mg_sp_release_tenant),
      .mg_sp_stop_valid      (mg_sp_stop_valid),
      .mg_sp_stop_tenant     (mg_sp_stop_tenant),
      .mg_sp_stop_slot       (mg_sp_stop_slot),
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
      .in_lane_valid_s1      (in_lane_valid_s1),
      .in_slots_source_s1    (in_slots_source_s1),
      .in_slots_hdr_s1       (in_slots_hdr_s1),
      .slots_add_accept_s1   (slots_add_accept_s1),
      .slots_add_written_s1  (slots_add_written_s1),
      .slots_stale_drop_s1   (slots_stale_drop_s1),
      .cp_mg_timeout_valid   (cp_mg_timeout_valid),
      .cp_mg_timeout         (cp_mg_timeout),
      .mg_cp_timeout_ready   (mg_cp_timeout_ready),
      .slots_wr_job_valid    (slots_wr_job_valid),
      .slots_wr_job          (slots_wr_job),
      .wr_slots_job_take     (wr_slots_job_take),
      .wr_slots_free_valid   (wr_slots_free_valid),
      .wr_slots_free_slot    (wr_slots_free_slot),
      .slots_ab_valid        (slots_ab_valid),
      .slots_ab_info         (slots_ab_info),
      .ab_slots_take         (ab_slots_take),
      .ab_slots_free_valid   (ab_slots_free_valid),
      .ab_slots_free_slot    (ab_slots_free_slot)
  );

  // RESET
  logic init_q = 1'b1;

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end

  always_comb begin
    assume (rst_n == !init_q);
  end

  // GHOST SLOT STATE
  // Kept from the ports alone: whether a bag holds the slot, its tenant, whether the
  // splitter has ended it, whether it went to the writer or the abort unit, and a use count
  // that grows past the four-bit generation.
  logic [MERGE_SLOTS-1:0] held_q;
  logic [MERGE_SLOTS-1:0] ended_q;
  logic [MERGE_SLOTS-1:0] with_writer_q;
  logic [MERGE_SLOTS-1:0] with_abort_q;
  logic [TENANT_W-1:0] tenant_q[MERGE_SLOTS];
  logic [UseWidth-1:0] uses_q[MERGE_SLOTS];
  logic writer_busy_q;
  logic [MSLOT_W-1:0] writer_slot_q;
  logic abort_busy_q;
  logic [MSLOT_W-1:0] abort_slot_q;

  // ENVIRONMENT
  // The splitter starts the offered slot with its generation when it takes it, and ends a
  // bag once. The writer and the abort unit each take one job at a time and free only the
  // slot of their job, and the abort unit yields to a writer free.
  always_comb begin
    if (sp_mg_slot_take) begin
      assume (mg_sp_slot_valid);
      assume (sp_mg_bag_start.merge_slot == mg_sp_slot);
      assume (sp_mg_bag_start.gen == mg_sp_gen);
    end
    if (sp_mg_bag_end_valid) begin
      assume (held_q[sp_mg_bag_end.merge_slot] && !ended_q[sp_mg_bag_end.merge_slot]);
      assume (!(sp_mg_slot_take && (sp_mg_bag_start.merge_slot == sp_mg_bag_end.merge_slot)));
    end
    if (wr_slots_job_take) begin
      assume (slots_wr_job_valid && !writer_busy_q);
    end
    if (ab_slots_take) begin
      assume (slots_ab_valid && !abort_busy_q);
    end
    if (wr_slots_free_valid) begin
      assume (writer_busy_q && (wr_slots_free_slot == writer_slot_q));
    end
    if (ab_slots_free_valid) begin
      assume (abort_busy_q && (ab_slots_free_slot == abort_slot_q) && !wr_slots_free_valid);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
      ended_q <= '0;
      with_writer_q <= '0;
      with_abort_q <= '0;
      writer_busy_q <= 1'b0;
      writer_slot_q <= '0;
      abort_busy_q <= 1'b0;
      abort_slot_q <= '0;
      for (int s = 0; s < MERGE_SLOTS; s++) begin
        tenant_q[s] <= '0;
        uses_q[s] <= '0;
      end
    end else begin
      if (sp_mg_slot_take) begin
        held_q[sp_mg_bag_start.merge_slot] <= 1'b1;
        ended_q[sp_mg_bag_start.merge_slot] <= 1'b0;
        tenant_q[sp_mg_bag_start.merge_slot] <= sp_mg_bag_start.tenant;
      end
      if (sp_mg_bag_end_valid) begin
        ended_q[sp_mg_bag_end.merge_slot] <= 1'b1;
      end
      if (wr_slots_job_take) begin
        writer_busy_q <= 1'b1;
        writer_slot_q <= slots_wr_job.slot;
        with_writer_q[slots_wr_job.slot] <= 1'b1;
      end
      if (ab_slots_take) begin
        abort_busy_q <= 1'b1;
        abort_slot_q <= slots_ab_info.slot;
        with_abort_q[slots_ab_info.slot] <= 1'b1;
      end
      if (wr_slots_free_valid) begin
        writer_busy_q <= 1'b0;
        held_q[wr_slots_free_slot] <= 1'b0;
        with_writer_q[wr_slots_free_slot] <= 1'b0;
        uses_q[wr_slots_free_slot] <= uses_q[wr_slots_free_slot] + 1'b1;
      end
      if (ab_slots_free_valid) begin
        abort_busy_q <= 1'b0;
        held_q[ab_slots_free_slot] <= 1'b0;
        with_abort_q[ab_slots_free_slot] <= 1'b0;
        uses_q[ab_slots_free_slot] <= uses_q[ab_slots_free_slot] + 1'b1;
      end
    end
  end

  // SLOT TABLE VIEW
  mg_phase_e slot_phase[MERGE_SLOTS];
  logic [GEN_W-1:0] slot_gen[MERGE_SLOTS];
  logic [TENANT_W-1:0] slot_tenant[MERGE_SLOTS];

  for (genvar s = 0; s < MERGE_SLOTS; s++) begin : g_view
    localparam int Group = s / MG_GROUP_SLOTS;
    localparam int Member = s % MG_GROUP_SLOTS;

    assign slot_phase[s] = u_dut.g_group[Group].u_group.g_slot[Member].u_slot.phase_q;
    assign slot_gen[s] = u_dut.g_group[Group].u_group.g_slot[Member].u_slot.gen_q;
    assign slot_tenant[s] = u_dut.g_group[Group].u_group.g_slot[Member].u_slot.info_q.tenant;
  end

  // PROPERTIES
  always_comb begin
    if (rst_n) begin
      // An offered slot is free, and a started slot is one that no bag holds.
      if (mg_sp_slot_valid) begin
        a_offer_free :
        assert (!held_q[mg_sp_slot] && (slot_phase[mg_sp_slot] == PH_IDLE) &&
                (mg_sp_gen == uses_q[mg_sp_slot][GEN_W-1:0]));
      end

      // A bag goes to the writer or the abort unit once, and is freed once.
      if (wr_slots_job_take) begin
        a_job_once :
        assert (held_q[slots_wr_job.slot] && ended_q[slots_wr_job.slot] &&
                !with_writer_q[slots_wr_job.slot] && !with_abort_q[slots_wr_job.slot] &&
                !(ab_slots_take && (slots_ab_info.slot == slots_wr_job.slot)));
      end
      if (ab_slots_take) begin
        a_abort_once :
        assert (held_q[slots_ab_info.slot] && ended_q[slots_ab_info.slot] &&
                !with_writer_q[slots_ab_info.slot] && !with_abort_q[slots_ab_info.slot]);
      end

      // A chunk is added only to a held slot of its own tenant and generation.
      for (int l = 0; l < MG_LANES; l++) begin
        if (slots_add_accept_s1[l] || slots_det_take_s1[l]) begin
          assert (held_q[in_slots_hdr_s1[l].merge_slot] &&
                  !with_writer_q[in_slots_hdr_s1[l].merge_slot] &&
                  !with_abort_q[in_slots_hdr_s1[l].merge_slot] &&
                  (in_slots_hdr_s1[l].tenant == tenant_q[in_slots_hdr_s1[l].merge_slot]) &&
                  (in_slots_hdr_s1[l].gen ==
                   uses_q[in_slots_hdr_s1[l].merge_slot][GEN_W-1:0]));
        end
      end
    end
  end

  // SLOT INVARIANTS
  // They tie the slot table to the ghost state so that k-induction closes. A slot is held from
  // its start to its free, open until its end, with the writer from its pick to its free and
  // with the abort unit likewise, and its generation counts its uses.
  for (genvar s = 0; s < MERGE_SLOTS; s++) begin : g_slot
    logic picked;
    logic aborting;
    logic offered;

    assign picked = u_dut.pick_valid_q && (u_dut.pick_slot_q == MSLOT_W'(s));
    assign aborting = u_dut.abort_valid_q && (u_dut.abort_slot_q == MSLOT_W'(s));
    assign offered = mg_sp_slot_valid && (mg_sp_slot == MSLOT_W'(s));

    always_comb begin
      if (rst_n) begin
        a_phase_known : assert (slot_phase[s] <= PH_FENCE);
        a_held_phase : assert (held_q[s] == (slot_phase[s] != PH_IDLE));
        a_open_phase : assert ((held_q[s] && !ended_q[s]) == (slot_phase[s] == PH_OPEN));
        a_gen_uses : assert (slot_gen[s] == uses_q[s][GEN_W-1:0]);
        a_write_phase : assert ((slot_phase[s] == PH_WRITE) == (with_writer_q[s] || picked));
        a_write_once : assert (!(with_writer_q[s] && picked));
        a_fence_phase : assert ((slot_phase[s] == PH_FENCE) == (with_abort_q[s] || aborting));
        a_fence_once : assert (!(with_abort_q[s] && aborting));
        a_writer_slot :
        assert (!with_writer_q[s] || (writer_busy_q && (writer_slot_q == MSLOT_W'(s))));
        a_abort_slot :
        assert (!with_abort_q[s] || (abort_busy_q && (abort_slot_q == MSLOT_W'(s))));
        a_free_idle : assert (!u_dut.free_q[s] || ((slot_phase[s] == PH_IDLE) && !offered));
        a_tenant_info : assert (!held_q[s] || (slot_tenant[s] == tenant_q[s]));
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      a_writer_busy : assert (!writer_busy_q || with_writer_q[writer_slot_q]);
      a_abort_busy : assert (!abort_busy_q || with_abort_q[abort_slot_q]);
    end
  end

  // REACH
  // A slot taken again after its free, and a slot whose generation has wrapped, at its
  // fifth use. The cover task shows both within its depth.
  logic [MERGE_SLOTS-1:0] reused;
  logic [MERGE_SLOTS-1:0] wrapped;

  always_comb begin
    for (int s = 0; s < MERGE_SLOTS; s++) begin
      reused[s] = sp_mg_slot_take && (mg_sp_slot == MSLOT_W'(s)) && (uses_q[s] != '0);
      wrapped[s] = sp_mg_slot_take && (mg_sp_slot == MSLOT_W'(s)) &&
          (uses_q[s] == UseWidth'(2 ** GEN_W));
    end
    if (rst_n) begin
      c_accept : cover (slots_add_accept_s1 != '0);
      c_reuse : cover (reused != '0);
      c_gen_wrap : cover (wrapped != '0);
    end
  end

endmodule
