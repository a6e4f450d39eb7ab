// One merge slot: bag record, source and chunk state, phase and abort cause.
module cnmp_host_mg_slot
  import cnmp_pkg::*;
  import cnmp_host_mg_pkg::*;
#(
    localparam int ChunksMax = MAX_DIM / CHUNK_FP32
) (
    input logic clk,
    input logic rst_n,

    // BAG START AND END
    input  logic                         in_start,
    input  mg_slot_info_t                in_start_info,
    input  logic                         in_end,
    input  logic                         in_end_select,
    // verilator lint_off UNUSEDSIGNAL
    // The slot of an end is decoded by the slot table.
    input  bag_end_t                     in_end_record,
    // verilator lint_on UNUSEDSIGNAL
    output logic                         out_end_det,    // open deterministic bag ended
    output logic          [TENANT_W-1:0] out_end_tenant,

    // LANES, s1
    input  logic          [MG_LANES-1:0] in_lane_select,
    input  mg_slot_lane_t [MG_LANES-1:0] in_lane,
    output logic          [MG_LANES-1:0] out_lane_take,
    output logic          [MG_LANES-1:0] out_lane_det,
    output logic          [MG_LANES-1:0] out_lane_last,
    output logic          [MG_LANES-1:0] out_lane_written,

    // TIMEOUT REPORT AND TEARDOWN
    input logic                              in_report_select,
    input mg_slot_report_t                   in_report,
    input logic            [NUM_TENANTS-1:0] in_teardown,

    // FREE LIST
    input  logic                in_offer_select,
    output logic [   GEN_W-1:0] out_offer_gen,
    input  logic                in_free,
    input  logic                in_freed_select,
    output logic [TENANT_W-1:0] out_freed_tenant,

    // WRITER
    output logic          out_write_req,
    input  logic          in_write_pick,
    input  logic          in_job_select,
    output logic          out_job_empty,
    output mg_slot_info_t out_job_info,

    // ABORT
    output logic                         out_aborting,
    input  logic                         in_abort_pick,
    input  logic                         in_abort_select,
    output logic          [   GEN_W-1:0] out_abort_gen,
    output logic          [NUM_DEST-1:0] out_abort_unread,
    output cause_e                       out_abort_cause,
    output logic                         out_abort_dest_valid,
    output logic          [  DEST_W-1:0] out_abort_dest,
    output mg_slot_info_t                out_abort_info,

    // DETERMINISTIC ORDER
    output logic                out_stop,
    output logic                out_stop_send,
    input  logic                in_stop_grant,
    output logic [TENANT_W-1:0] out_stop_tenant,
    output logic                out_det_hold,
    input  logic                in_pop,
    input  logic                in_pop_done
);

  // STATE
  mg_phase_e phase_q;
  logic [GEN_W-1:0] gen_q;
  mg_slot_info_t info_q;
  logic [NUM_DEST-1:0] expected_q;
  logic [NUM_DEST-1:0] complete_q;  // every chunk of the source added
  logic [NUM_DEST-1:0][CHUNK_W-1:0] next_chunk_q;  // terms taken, if deterministic
  logic [ChunksMax-1:0] written_q;  // chunk holds a partial
  cause_e cause_q;
  logic cause_dest_valid_q;  // the cause came from a known rank
  logic [DEST_W-1:0] cause_dest_q;
  logic stop_q;  // deterministic bag aborted before its end, splitter asked
  logic stop_send_q;  // stop request still to send
  logic det_hold_q;  // deterministic bag still listed in the order unit
  logic det_done_q;  // every term of the bag added

  // LANE TAG CHECK, s1
  // A deterministic chunk must be the next chunk of the term granted for the bag, which the
  // order unit matches. It is taken while the bag is still open too. Its term number must also
  // match the count of terms taken from the source, kept in the source's chunk counter, or a
  // late repeat of the previous term's last chunk would pass for the granted term's chunk.
  logic [MG_LANES-1:0] lane_take;
  logic [MG_LANES-1:0] lane_det;
  logic [MG_LANES-1:0] lane_last;

  always_comb begin
    for (int l = 0; l < MG_LANES; l++) begin
      logic tag_ok;
      logic default_ok;
      logic det_ok;
      tag_ok = in_lane_select[l] && in_lane[l].check && info_q.tenant == in_lane[l].tenant &&
          gen_q == in_lane[l].gen;
      default_ok = !info_q.det && phase_q == PH_WAIT && !in_lane[l].term &&
          expected_q[in_lane[l].source] && !complete_q[in_lane[l].source] &&
          next_chunk_q[in_lane[l].source] == in_lane[l].chunk;
      det_ok = info_q.det && (phase_q == PH_OPEN || phase_q == PH_WAIT) && !stop_q &&
          in_lane[l].det_match && next_chunk_q[in_lane[l].source] == in_lane[l].term_seq;
      lane_det[l] = tag_ok && det_ok;
      lane_take[l] = tag_ok && (default_ok || det_ok);
      lane_last[l] = in_lane[l].chunk == info_q.last_chunk;
    end
  end

  assign out_lane_take = lane_take;
  assign out_lane_det  = lane_det;
  assign out_lane_last = in_lane_select & lane_last;

  always_comb begin
    for (int l = 0; l < MG_LANES; l++) begin
      out_lane_written[l] = in_lane_select[l] && written_q[in_lane[l].chunk];
    end
  end

  // TIMEOUT REPORT
  // A deterministic bag has no per-source completion, so any report of its tag counts.
  logic report_hit;

  always_comb begin
    logic tag_ok;
    logic default_ok;
    logic det_ok;
    tag_ok = in_report_select && in_report.check && info_q.tenant == in_report.tenant &&
        gen_q == in_report.gen;
    default_ok = !info_q.det && phase_q == PH_WAIT && expected_q[in_report.source] &&
        !complete_q[in_report.source];
    det_ok = info_q.det && !stop_q && (phase_q == PH_OPEN || phase_q == PH_WAIT);
    report_hit = tag_ok && (default_ok || det_ok);
  end

  // EVENTS
  logic flag_hit;
  cause_e flag_cause;
  logic [DEST_W-1:0] flag_dest;
  logic teardown_hit;

  always_comb begin
    flag_hit   = 1'b0;
    flag_cause = CAUSE_NONE;
    flag_dest  = '0;
    for (int l = MG_LANES - 1; l >= 0; l--) begin
      if (lane_take[l] && in_lane[l].error) begin
        flag_hit   = 1'b1;
        flag_cause = in_lane[l].cause;
        flag_dest  = in_lane[l].source;
      end
    end
  end

  assign teardown_hit = phase_q == PH_WAIT && in_teardown[info_q.tenant];

  // PHASE, CAUSE AND GENERATION
  // In a collecting slot the writer pick wins over an abort of the same cycle, so the bag is
  // counted once. A flagged chunk, a timeout report and a teardown abort in that order.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= PH_IDLE;
      cause_q <= CAUSE_NONE;
      cause_dest_valid_q <= 1'b0;
      cause_dest_q <= '0;
      gen_q <= '0;
    end else begin
      case (phase_q)
        PH_IDLE: begin
          if (in_start) begin
            phase_q <= PH_OPEN;
            cause_q <= CAUSE_NONE;
            cause_dest_valid_q <= 1'b0;
          end
        end
        PH_OPEN: begin
          // A flagged term or a timeout report in the cycle of the bag end aborts the bag at
          // that end, because no stop can be sent for it any more.
          if (in_end) begin
            phase_q <= (in_end_record.abort_bag || stop_q || flag_hit || report_hit) ?
                PH_ABORT : PH_WAIT;
            if (stop_q || in_end_record.abort_bag) begin
              if (!stop_q) begin
                cause_q <= in_end_record.cause;
                cause_dest_valid_q <= in_end_record.dest_valid;
                cause_dest_q <= in_end_record.dest;
              end
            end else if (flag_hit) begin
              cause_q <= flag_cause;
              cause_dest_valid_q <= 1'b1;
              cause_dest_q <= flag_dest;
            end else if (report_hit) begin
              cause_q <= in_report.cause;
              cause_dest_valid_q <= 1'b1;
              cause_dest_q <= in_report.source;
            end else begin
              cause_q <= in_end_record.cause;
              cause_dest_valid_q <= in_end_record.dest_valid;
              cause_dest_q <= in_end_record.dest;
            end
          end else if (!stop_q && flag_hit) begin
            cause_q <= flag_cause;
            cause_dest_valid_q <= 1'b1;
            cause_dest_q <= flag_dest;
          end else if (!stop_q && report_hit) begin
            cause_q <= in_report.cause;
            cause_dest_valid_q <= 1'b1;
            cause_dest_q <= in_report.source;
          end
        end
        PH_WAIT: begin
          if (in_write_pick) begin
            phase_q <= PH_WRITE;
          end else if (flag_hit) begin
            phase_q <= PH_ABORT;
            cause_q <= flag_cause;
            cause_dest_valid_q <= 1'b1;
            cause_dest_q <= flag_dest;
          end else if (report_hit) begin
            phase_q <= PH_ABORT;
            cause_q <= in_report.cause;
            cause_dest_valid_q <= 1'b1;
            cause_dest_q <= in_report.source;
          end else if (teardown_hit) begin
            phase_q <= PH_ABORT;
            cause_q <= CAUSE_TEARDOWN;
            cause_dest_valid_q <= 1'b0;
          end
        end
        PH_ABORT: begin
          if (in_abort_pick) begin
            phase_q <= PH_FENCE;
          end
        end
        PH_WRITE, PH_FENCE: begin
          if (in_free) begin
            phase_q <= PH_IDLE;
            gen_q   <= gen_q + 1'b1;
          end
        end
        default: phase_q <= PH_IDLE;
      endcase
    end
  end

  // BAG RECORD
  always_ff @(posedge clk) begin
    if (in_start) begin
      info_q <= in_start_info;
    end
  end

  // SOURCES AND CHUNKS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected_q <= '0;
      complete_q <= '0;
      next_chunk_q <= '0;
      written_q <= '0;
    end else begin
      if (in_start) begin
        expected_q <= '0;
        complete_q <= '0;
        next_chunk_q <= '0;
        written_q <= '0;
      end
      if (in_end) begin
        expected_q <= in_end_record.empty ? '0 : in_end_record.sources;
      end
      for (int l = 0; l < MG_LANES; l++) begin
        if (lane_take[l]) begin
          written_q[in_lane[l].chunk] <= 1'b1;
        end
        if (lane_take[l] && !lane_det[l]) begin
          next_chunk_q[in_lane[l].source] <= in_lane[l].chunk + 1'b1;
          if (lane_last[l]) begin
            complete_q[in_lane[l].source] <= 1'b1;
          end
        end
        if (lane_det[l] && lane_last[l]) begin
          next_chunk_q[in_lane[l].source] <= next_chunk_q[in_lane[l].source] + 1'b1;
        end
      end
    end
  end

  // DETERMINISTIC BAG
  // A deterministic bag that fails before its end stays open until the splitter has ended it,
  // so that its final source set is known before the fence. The order unit keeps the slot
  // until it has passed the bag's place in the trace.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stop_q <= 1'b0;
      stop_send_q <= 1'b0;
      det_hold_q <= 1'b0;
      det_done_q <= 1'b0;
    end else if (in_start) begin
      stop_q <= 1'b0;
      stop_send_q <= 1'b0;
      det_hold_q <= in_start_info.det;
      det_done_q <= 1'b0;
    end else begin
      if (phase_q == PH_OPEN && info_q.det && !stop_q && !in_end && (flag_hit || report_hit)) begin
        stop_q <= 1'b1;
        stop_send_q <= 1'b1;
      end else if (in_stop_grant) begin
        stop_send_q <= 1'b0;
      end
      if (in_pop) begin
        det_hold_q <= 1'b0;
        det_done_q <= in_pop_done;
      end
    end
  end

  // REQUESTS
  assign out_write_req = phase_q == PH_WAIT &&
      (info_q.det ? det_done_q : (expected_q & ~complete_q) == '0);
  assign out_aborting = phase_q == PH_ABORT;
  assign out_stop = stop_q;
  assign out_stop_send = stop_send_q;
  assign out_det_hold = det_hold_q;
  assign out_end_det = in_end && info_q.det && phase_q == PH_OPEN;

  // READ PORTS
  // Each read is gated by its one-hot select, so the slot table reads a port as the OR of
  // every slot's output.
  assign out_end_tenant = in_end_select ? info_q.tenant : '0;
  assign out_offer_gen = in_offer_select ? gen_q : '0;
  assign out_freed_tenant = in_freed_select ? info_q.tenant : '0;
  assign out_job_empty = in_job_select && expected_q == '0;
  assign out_job_info = in_job_select ? info_q : '0;
  assign out_abort_gen = in_abort_select ? gen_q : '0;
  assign out_abort_unread = in_abort_select ? expected_q & ~complete_q : '0;
  assign out_abort_cause = in_abort_select ? cause_q : CAUSE_NONE;
  assign out_abort_dest_valid = in_abort_select && cause_dest_valid_q;
  assign out_abort_dest = in_abort_select ? cause_dest_q : '0;
  assign out_abort_info = in_abort_select ? info_q : '0;
  assign out_stop_tenant = in_stop_grant ? info_q.tenant : '0;

endmodule
