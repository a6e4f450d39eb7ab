// Merge slot state, free list, chunk tag check and slot hand-off to the writer and abort.
module cnmp_host_mg_slots
  import cnmp_pkg::*;
  import cnmp_host_mg_pkg::*;
#(
    localparam int ChunksMax = MAX_DIM / CHUNK_FP32,
    localparam int ChanIdxWidth = $clog2(NUM_CHANNELS),
    localparam int InUseWidth = MSLOT_W + 1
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

  // SLOT STATE
  mg_phase_e phase_q[MERGE_SLOTS];
  logic [GEN_W-1:0] gen_q[MERGE_SLOTS];
  mg_slot_info_t [MERGE_SLOTS-1:0] info_q;
  logic [NUM_DEST-1:0] expected_q[MERGE_SLOTS];
  logic [NUM_DEST-1:0] complete_q[MERGE_SLOTS];  // every chunk of the source added
  logic [NUM_DEST-1:0][CHUNK_W-1:0] next_chunk_q[MERGE_SLOTS];  // terms taken, if deterministic
  logic [ChunksMax-1:0] written_q[MERGE_SLOTS];  // chunk holds a partial
  cause_e cause_q[MERGE_SLOTS];
  logic [MERGE_SLOTS-1:0] cause_dest_valid_q;  // the cause came from a known rank
  logic [DEST_W-1:0] cause_dest_q[MERGE_SLOTS];
  logic [MERGE_SLOTS-1:0] free_q;
  logic [MERGE_SLOTS-1:0] stop_q;  // deterministic bag aborted before its end, splitter asked
  logic [MERGE_SLOTS-1:0] stop_send_q;  // stop request still to send
  logic [MERGE_SLOTS-1:0] det_hold_q;  // deterministic bag still listed in the order unit
  logic [MERGE_SLOTS-1:0] det_done_q;  // every term of the bag added
  logic [NUM_TENANTS-1:0] teardown_q;
  logic [NUM_TENANTS-1:0][InUseWidth-1:0] in_use_q;

  // Per-slot events of this cycle.
  logic [MERGE_SLOTS-1:0] start_hit;
  logic [MERGE_SLOTS-1:0] end_hit;
  logic [MERGE_SLOTS-1:0] flag_hit;
  logic [MERGE_SLOTS-1:0] report_hit;
  logic [MERGE_SLOTS-1:0] teardown_hit;
  logic [MERGE_SLOTS-1:0] pick_hit;
  logic [MERGE_SLOTS-1:0] abort_pick_hit;
  logic [MERGE_SLOTS-1:0] free_hit;
  cause_e flag_cause[MERGE_SLOTS];
  logic [DEST_W-1:0] flag_dest[MERGE_SLOTS];
  logic [MERGE_SLOTS-1:0] write_req;
  logic [MERGE_SLOTS-1:0] abort_req;

  // FREE LIST
  // The offered slot is held out of free_q, so a take loads the next offer in the same cycle.
  logic [MERGE_SLOTS-1:0] free_grant;
  logic [MSLOT_W-1:0] free_idx;
  logic free_any;
  logic offer_load;
  logic offer_valid_q;
  logic [MSLOT_W-1:0] offer_slot_q;
  logic [GEN_W-1:0] offer_gen_q;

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
      offer_gen_q  <= gen_q[free_idx];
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
  logic [MG_LANES-1:0] lane_last;
  logic [MG_LANES-1:0] lane_det;
  logic [MG_LANES-1:0][MSLOT_W-1:0] lane_slot;
  logic [MG_LANES-1:0][DEST_W-1:0] lane_source;
  logic [MG_LANES-1:0][CHUNK_W-1:0] lane_chunk;

  // A deterministic chunk must be the next chunk of the term granted for the bag, which the
  // order unit matches. It is taken while the bag is still open too. Its term number must also
  // match the count of terms taken from the source, kept in the source's chunk counter, or a
  // late repeat of the previous term's last chunk would pass for the granted term's chunk.
  always_comb begin
    slots_stale_drop_s1 = '0;
    for (int l = 0; l < MG_LANES; l++) begin
      logic source_ok;
      logic tag_ok;
      logic default_ok;
      logic det_ok;
      mg_phase_e slot_phase;
      logic [TENANT_W-1:0] slot_tenant;
      logic [CHUNK_W-1:0] slot_last_chunk;
      lane_slot[l] = in_slots_hdr_s1[l].merge_slot;
      lane_chunk[l] = in_slots_hdr_s1[l].chunk;
      source_ok = in_slots_source_s1[l] < DEST_W'(NUM_DEST);
      lane_source[l] = source_ok ? in_slots_source_s1[l] : '0;
      slot_phase = phase_q[lane_slot[l]];
      slot_tenant = info_q[lane_slot[l]].tenant;
      slot_last_chunk = info_q[lane_slot[l]].last_chunk;
      tag_ok = in_lane_valid_s1[l] && source_ok && slot_tenant == in_slots_hdr_s1[l].tenant &&
          gen_q[lane_slot[l]] == in_slots_hdr_s1[l].gen &&
          in_slots_hdr_s1[l].rsp_type == RSP_CHUNK;
      default_ok = !info_q[lane_slot[l]].det && slot_phase == PH_WAIT &&
          !in_slots_hdr_s1[l].term && expected_q[lane_slot[l]][lane_source[l]] &&
          !complete_q[lane_slot[l]][lane_source[l]] &&
          next_chunk_q[lane_slot[l]][lane_source[l]] == lane_chunk[l];
      det_ok = info_q[lane_slot[l]].det && (slot_phase == PH_OPEN || slot_phase == PH_WAIT) &&
          !stop_q[lane_slot[l]] && det_slots_match_s1[l] &&
          next_chunk_q[lane_slot[l]][lane_source[l]] == in_slots_hdr_s1[l].term_seq[CHUNK_W-1:0];
      lane_det[l] = tag_ok && det_ok;
      lane_take[l] = tag_ok && (default_ok || det_ok);
      lane_last[l] = lane_chunk[l] == slot_last_chunk;
      slots_det_take_s1[l] = lane_det[l];
      slots_det_last_s1[l] = lane_last[l];
      slots_add_accept_s1[l] = lane_take[l] && !in_slots_hdr_s1[l].error;
      slots_add_written_s1[l] = written_q[lane_slot[l]][lane_chunk[l]];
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
  logic report_match;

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

  // A deterministic bag has no per-source completion, so any report of its tag counts.
  always_comb begin
    logic [DEST_W-1:0] source;
    logic tag_ok;
    logic default_ok;
    logic det_ok;
    source = (report_q.source < DEST_W'(NUM_DEST)) ? report_q.source : '0;
    tag_ok = report_valid_q && report_q.source < DEST_W'(NUM_DEST) &&
        info_q[report_q.merge_slot].tenant == report_q.tenant &&
        gen_q[report_q.merge_slot] == report_q.gen;
    default_ok = !info_q[report_q.merge_slot].det && phase_q[report_q.merge_slot] == PH_WAIT &&
        expected_q[report_q.merge_slot][source] && !complete_q[report_q.merge_slot][source];
    det_ok = info_q[report_q.merge_slot].det && !stop_q[report_q.merge_slot] &&
        (phase_q[report_q.merge_slot] == PH_OPEN || phase_q[report_q.merge_slot] == PH_WAIT);
    report_match = tag_ok && (default_ok || det_ok);
  end

  // WRITER AND ABORT PICKS
  logic [MERGE_SLOTS-1:0] write_grant;
  logic [MSLOT_W-1:0] write_idx;
  logic write_any;
  logic pick_load;
  logic pick_valid_q;
  logic [MSLOT_W-1:0] pick_slot_q;
  logic [MERGE_SLOTS-1:0] abort_grant;
  logic [MSLOT_W-1:0] abort_idx;
  logic abort_any;
  logic abort_load;
  logic abort_valid_q;
  logic [MSLOT_W-1:0] abort_slot_q;

  always_comb begin
    for (int s = 0; s < MERGE_SLOTS; s++) begin
      write_req[s] = phase_q[s] == PH_WAIT &&
          (info_q[s].det ? det_done_q[s] : (expected_q[s] & ~complete_q[s]) == '0);
      abort_req[s] = phase_q[s] == PH_ABORT && !det_hold_q[s];
    end
  end

  cnmp_arb_rr #(
      .N(MERGE_SLOTS)
  ) u_write_arb (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_req       (write_req),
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

  assign slots_wr_job_valid = pick_valid_q;
  assign slots_wr_job = '{
          slot: pick_slot_q,
          empty: expected_q[pick_slot_q] == '0,
          info: info_q[pick_slot_q]
      };

  assign slots_ab_valid = abort_valid_q;
  assign slots_ab_info = '{
          slot: abort_slot_q,
          gen: gen_q[abort_slot_q],
          unread: expected_q[abort_slot_q] & ~complete_q[abort_slot_q],
          cause: cause_q[abort_slot_q],
          dest_valid: cause_dest_valid_q[abort_slot_q],
          dest: cause_dest_q[abort_slot_q],
          info: info_q[abort_slot_q]
      };

  // EVENTS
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
      end_hit[s] = sp_mg_bag_end_valid && int'(sp_mg_bag_end.merge_slot) == s;
      report_hit[s] = report_match && int'(report_q.merge_slot) == s;
      teardown_hit[s] = phase_q[s] == PH_WAIT && teardown_q[info_q[s].tenant];
      pick_hit[s] = pick_load && write_grant[s];
      abort_pick_hit[s] = abort_load && abort_grant[s];
      free_hit[s] = (wr_slots_free_valid && int'(wr_slots_free_slot) == s) ||
          (ab_slots_free_valid && int'(ab_slots_free_slot) == s);
      flag_hit[s] = 1'b0;
      flag_cause[s] = CAUSE_NONE;
      flag_dest[s] = '0;
      for (int l = MG_LANES - 1; l >= 0; l--) begin
        if (lane_take[l] && in_slots_hdr_s1[l].error && int'(lane_slot[l]) == s) begin
          flag_hit[s]   = 1'b1;
          flag_cause[s] = cause_e'(in_slots_hdr_s1[l].cause);
          flag_dest[s]  = lane_source[l];
        end
      end
    end
  end

  // PHASE, CAUSE AND GENERATION
  // In a collecting slot the writer pick wins over an abort of the same cycle, so the bag is
  // counted once. A flagged chunk, a timeout report and a teardown abort in that order.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < MERGE_SLOTS; s++) begin
        phase_q[s] <= PH_IDLE;
        cause_q[s] <= CAUSE_NONE;
        cause_dest_valid_q[s] <= 1'b0;
        cause_dest_q[s] <= '0;
        gen_q[s] <= '0;
      end
    end else begin
      for (int s = 0; s < MERGE_SLOTS; s++) begin
        case (phase_q[s])
          PH_IDLE: begin
            if (start_hit[s]) begin
              phase_q[s] <= PH_OPEN;
              cause_q[s] <= CAUSE_NONE;
              cause_dest_valid_q[s] <= 1'b0;
            end
          end
          PH_OPEN: begin
            // A flagged term or a timeout report in the cycle of the bag end aborts the bag
            // at that end, because no stop can be sent for it any more.
            if (end_hit[s]) begin
              phase_q[s] <= (sp_mg_bag_end.abort_bag || stop_q[s] || flag_hit[s] ||
                             report_hit[s]) ? PH_ABORT : PH_WAIT;
              if (stop_q[s] || sp_mg_bag_end.abort_bag) begin
                if (!stop_q[s]) begin
                  cause_q[s] <= sp_mg_bag_end.cause;
                  cause_dest_valid_q[s] <= sp_mg_bag_end.dest_valid;
                  cause_dest_q[s] <= sp_mg_bag_end.dest;
                end
              end else if (flag_hit[s]) begin
                cause_q[s] <= flag_cause[s];
                cause_dest_valid_q[s] <= 1'b1;
                cause_dest_q[s] <= flag_dest[s];
              end else if (report_hit[s]) begin
                cause_q[s] <= report_q.cause;
                cause_dest_valid_q[s] <= 1'b1;
                cause_dest_q[s] <= report_q.source;
              end else begin
                cause_q[s] <= sp_mg_bag_end.cause;
                cause_dest_valid_q[s] <= sp_mg_bag_end.dest_valid;
                cause_dest_q[s] <= sp_mg_bag_end.dest;
              end
            end else if (!stop_q[s] && flag_hit[s]) begin
              cause_q[s] <= flag_cause[s];
              cause_dest_valid_q[s] <= 1'b1;
              cause_dest_q[s] <= flag_dest[s];
            end else if (!stop_q[s] && report_hit[s]) begin
              cause_q[s] <= report_q.cause;
              cause_dest_valid_q[s] <= 1'b1;
              cause_dest_q[s] <= report_q.source;
            end
          end
          PH_WAIT: begin
            if (pick_hit[s]) begin
              phase_q[s] <= PH_WRITE;
            end else if (flag_hit[s]) begin
              phase_q[s] <= PH_ABORT;
              cause_q[s] <= flag_cause[s];
              cause_dest_valid_q[s] <= 1'b1;
              cause_dest_q[s] <= flag_dest[s];
            end else if (report_hit[s]) begin
              phase_q[s] <= PH_ABORT;
              cause_q[s] <= report_q.cause;
              cause_dest_valid_q[s] <= 1'b1;
              cause_dest_q[s] <= report_q.source;
            end else if (teardown_hit[s]) begin
              phase_q[s] <= PH_ABORT;
              cause_q[s] <= CAUSE_TEARDOWN;
              cause_dest_valid_q[s] <= 1'b0;
            end
          end
          PH_ABORT: begin
            if (abort_pick_hit[s]) begin
              phase_q[s] <= PH_FENCE;
            end
          end
          PH_WRITE, PH_FENCE: begin
            if (free_hit[s]) begin
              phase_q[s] <= PH_IDLE;
              gen_q[s]   <= gen_q[s] + 1'b1;
            end
          end
          default: phase_q[s] <= PH_IDLE;
        endcase
      end
    end
  end

  // BAG RECORDS
  always_ff @(posedge clk) begin
    if (sp_mg_bag_start_valid) begin
      info_q[sp_mg_bag_start.merge_slot] <= '{
          tenant: sp_mg_bag_start.tenant,
          desc_slot: sp_mg_bag_start.desc_slot,
          det: sp_mg_bag_start.det,
          op: sp_mg_bag_start.op,
          length: sp_mg_bag_start.length,
          bag: sp_mg_bag_start.bag[15:0],
          last_chunk: CHUNK_W'((sp_mg_bag_start.dim >> 4) - 1'b1),
          out_line: sp_mg_bag_start.out_addr[AXI_ADDR_W-1:6]
      };
    end
  end

  // SOURCES AND CHUNKS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < MERGE_SLOTS; s++) begin
        expected_q[s] <= '0;
        complete_q[s] <= '0;
        next_chunk_q[s] <= '0;
        written_q[s] <= '0;
      end
    end else begin
      if (sp_mg_bag_start_valid) begin
        expected_q[sp_mg_bag_start.merge_slot] <= '0;
        complete_q[sp_mg_bag_start.merge_slot] <= '0;
        next_chunk_q[sp_mg_bag_start.merge_slot] <= '0;
        written_q[sp_mg_bag_start.merge_slot] <= '0;
      end
      if (sp_mg_bag_end_valid) begin
        expected_q[sp_mg_bag_end.merge_slot] <= sp_mg_bag_end.empty ? '0 : sp_mg_bag_end.sources;
      end
      for (int l = 0; l < MG_LANES; l++) begin
        if (lane_take[l]) begin
          written_q[lane_slot[l]][lane_chunk[l]] <= 1'b1;
        end
        if (lane_take[l] && !lane_det[l]) begin
          next_chunk_q[lane_slot[l]][lane_source[l]] <= lane_chunk[l] + 1'b1;
          if (lane_last[l]) begin
            complete_q[lane_slot[l]][lane_source[l]] <= 1'b1;
          end
        end
        if (lane_det[l] && lane_last[l]) begin
          next_chunk_q[lane_slot[l]][lane_source[l]] <=
              next_chunk_q[lane_slot[l]][lane_source[l]] + 1'b1;
        end
      end
    end
  end

  // DETERMINISTIC BAGS
  // A deterministic bag that fails before its end stays open until the splitter has ended it,
  // so that its final source set is known before the fence. The order unit keeps the slot
  // until it has passed the bag's place in the trace.
  logic [MERGE_SLOTS-1:0] stop_grant;
  logic [MSLOT_W-1:0] stop_idx;
  logic stop_any;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stop_q <= '0;
      stop_send_q <= '0;
      det_hold_q <= '0;
      det_done_q <= '0;
    end else begin
      for (int s = 0; s < MERGE_SLOTS; s++) begin
        logic stop_now;
        stop_now = phase_q[s] == PH_OPEN && info_q[s].det && !stop_q[s] && !end_hit[s] &&
            (flag_hit[s] || report_hit[s]);
        if (start_hit[s]) begin
          stop_q[s] <= 1'b0;
          stop_send_q[s] <= 1'b0;
          det_hold_q[s] <= sp_mg_bag_start.det;
          det_done_q[s] <= 1'b0;
        end else begin
          if (stop_now) begin
            stop_q[s] <= 1'b1;
            stop_send_q[s] <= 1'b1;
          end else if (stop_any && stop_grant[s]) begin
            stop_send_q[s] <= 1'b0;
          end
          if (det_slots_pop_valid && int'(det_slots_pop_slot) == s) begin
            det_hold_q[s] <= 1'b0;
            det_done_q[s] <= det_slots_pop_done;
          end
        end
      end
    end
  end

  cnmp_arb_rr #(
      .N(MERGE_SLOTS)
  ) u_stop_arb (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_req       (stop_send_q),
      .in_advance   (stop_any),
      .out_grant    (stop_grant),
      .out_grant_idx(stop_idx),
      .out_valid    (stop_any)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mg_sp_stop_valid  <= 1'b0;
      mg_sp_stop_tenant <= '0;
      mg_sp_stop_slot   <= '0;
    end else begin
      mg_sp_stop_valid <= stop_any;
      if (stop_any) begin
        mg_sp_stop_tenant <= info_q[stop_idx].tenant;
        mg_sp_stop_slot   <= stop_idx;
      end
    end
  end

  always_comb begin
    for (int s = 0; s < MERGE_SLOTS; s++) begin
      slots_det_cancel[s] = stop_q[s] || phase_q[s] == PH_ABORT;
    end
  end

  assign slots_det_start_valid = sp_mg_bag_start_valid && sp_mg_bag_start.det;
  assign slots_det_start_tenant = sp_mg_bag_start.tenant;
  assign slots_det_start_slot = sp_mg_bag_start.merge_slot;
  assign slots_det_start_last_chunk = CHUNK_W'((sp_mg_bag_start.dim >> 4) - 1'b1);
  assign slots_det_end_valid = sp_mg_bag_end_valid && info_q[sp_mg_bag_end.merge_slot].det &&
      phase_q[sp_mg_bag_end.merge_slot] == PH_OPEN;
  assign slots_det_end_tenant = info_q[sp_mg_bag_end.merge_slot].tenant;
  assign slots_det_end_slot = sp_mg_bag_end.merge_slot;

  // RELEASES AND TENANT USE
  // The abort unit yields to a writer free, so at most one slot is freed per cycle.
  logic [MSLOT_W-1:0] freed_slot;
  logic freed;

  assign freed = wr_slots_free_valid || ab_slots_free_valid;
  assign freed_slot = wr_slots_free_valid ? wr_slots_free_slot : ab_slots_free_slot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mg_sp_release_valid <= 1'b0;
      mg_sp_release_tenant <= '0;
      in_use_q <= '0;
    end else begin
      mg_sp_release_valid <= freed;
      if (freed) begin
        mg_sp_release_tenant <= info_q[freed_slot].tenant;
      end
      for (int t = 0; t < NUM_TENANTS; t++) begin
        logic up;
        logic down;
        up   = sp_mg_bag_start_valid && int'(sp_mg_bag_start.tenant) == t;
        down = freed && int'(info_q[freed_slot].tenant) == t;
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
