// A group of merge slots and the OR of their gated read ports.
module cnmp_host_mg_slot_group
  import cnmp_pkg::*;
  import cnmp_host_mg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // BAG START AND END
    input  logic          [MG_GROUP_SLOTS-1:0] in_start,
    input  mg_slot_info_t                      in_start_info,
    input  logic          [MG_GROUP_SLOTS-1:0] in_end,
    input  logic          [MG_GROUP_SLOTS-1:0] in_end_select,
    input  bag_end_t                           in_end_record,
    output logic                               out_end_det,
    output logic          [      TENANT_W-1:0] out_end_tenant,

    // LANES, s1
    input  logic          [MG_GROUP_SLOTS-1:0][MG_LANES-1:0] in_lane_select,
    input  mg_slot_lane_t [      MG_LANES-1:0]               in_lane,
    output logic          [      MG_LANES-1:0]               out_lane_take,
    output logic          [      MG_LANES-1:0]               out_lane_det,
    output logic          [      MG_LANES-1:0]               out_lane_last,
    output logic          [      MG_LANES-1:0]               out_lane_written,

    // TIMEOUT REPORT AND TEARDOWN
    input logic            [MG_GROUP_SLOTS-1:0] in_report_select,
    input mg_slot_report_t                      in_report,
    input logic            [   NUM_TENANTS-1:0] in_teardown,

    // FREE LIST
    input  logic [MG_GROUP_SLOTS-1:0] in_offer_select,
    output logic [         GEN_W-1:0] out_offer_gen,
    input  logic [MG_GROUP_SLOTS-1:0] in_free,
    input  logic [MG_GROUP_SLOTS-1:0] in_freed_select,
    output logic [      TENANT_W-1:0] out_freed_tenant,

    // WRITER
    output logic          [MG_GROUP_SLOTS-1:0] out_write_req,
    input  logic          [MG_GROUP_SLOTS-1:0] in_write_pick,
    input  logic          [MG_GROUP_SLOTS-1:0] in_job_select,
    output logic                               out_job_empty,
    output mg_slot_info_t                      out_job_info,

    // ABORT
    output logic          [MG_GROUP_SLOTS-1:0] out_aborting,
    input  logic          [MG_GROUP_SLOTS-1:0] in_abort_pick,
    input  logic          [MG_GROUP_SLOTS-1:0] in_abort_select,
    output logic          [         GEN_W-1:0] out_abort_gen,
    output logic          [      NUM_DEST-1:0] out_abort_unread,
    output logic          [       CAUSE_W-1:0] out_abort_cause,
    output logic                               out_abort_dest_valid,
    output logic          [        DEST_W-1:0] out_abort_dest,
    output mg_slot_info_t                      out_abort_info,

    // DETERMINISTIC ORDER
    output logic [MG_GROUP_SLOTS-1:0] out_stop,
    output logic [MG_GROUP_SLOTS-1:0] out_stop_send,
    input  logic [MG_GROUP_SLOTS-1:0] in_stop_grant,
    output logic [      TENANT_W-1:0] out_stop_tenant,
    output logic [MG_GROUP_SLOTS-1:0] out_det_hold,
    input  logic [MG_GROUP_SLOTS-1:0] in_pop,
    input  logic                      in_pop_done
);

  // SLOTS
  logic [MG_GROUP_SLOTS-1:0] slot_end_det;
  logic [MG_GROUP_SLOTS-1:0][TENANT_W-1:0] slot_end_tenant;
  logic [MG_GROUP_SLOTS-1:0][MG_LANES-1:0] slot_lane_take;
  logic [MG_GROUP_SLOTS-1:0][MG_LANES-1:0] slot_lane_det;
  logic [MG_GROUP_SLOTS-1:0][MG_LANES-1:0] slot_lane_last;
  logic [MG_GROUP_SLOTS-1:0][MG_LANES-1:0] slot_lane_written;
  logic [MG_GROUP_SLOTS-1:0][GEN_W-1:0] slot_offer_gen;
  logic [MG_GROUP_SLOTS-1:0][TENANT_W-1:0] slot_freed_tenant;
  logic [MG_GROUP_SLOTS-1:0] slot_job_empty;
  mg_slot_info_t [MG_GROUP_SLOTS-1:0] slot_job_info;
  logic [MG_GROUP_SLOTS-1:0][GEN_W-1:0] slot_abort_gen;
  logic [MG_GROUP_SLOTS-1:0][NUM_DEST-1:0] slot_abort_unread;
  cause_e [MG_GROUP_SLOTS-1:0] slot_abort_cause;
  logic [MG_GROUP_SLOTS-1:0] slot_abort_dest_valid;
  logic [MG_GROUP_SLOTS-1:0][DEST_W-1:0] slot_abort_dest;
  mg_slot_info_t [MG_GROUP_SLOTS-1:0] slot_abort_info;
  logic [MG_GROUP_SLOTS-1:0][TENANT_W-1:0] slot_stop_tenant;

  for (genvar s = 0; s < MG_GROUP_SLOTS; s++) begin : g_slot
    cnmp_host_mg_slot u_slot (
        .clk                 (clk),
        .rst_n               (rst_n),
        .in_start            (in_start[s]),
        .in_start_info       (in_start_info),
        .in_end              (in_end[s]),
        .in_end_select       (in_end_select[s]),
        .in_end_record       (in_end_record),
        .out_end_det         (slot_end_det[s]),
        .out_end_tenant      (slot_end_tenant[s]),
        .in_lane_select      (in_lane_select[s]),
        .in_lane             (in_lane),
        .out_lane_take       (slot_lane_take[s]),
        .out_lane_det        (slot_lane_det[s]),
        .out_lane_last       (slot_lane_last[s]),
        .out_lane_written    (slot_lane_written[s]),
        .in_report_select    (in_report_select[s]),
        .in_report           (in_report),
        .in_teardown         (in_teardown),
        .in_offer_select     (in_offer_select[s]),
        .out_offer_gen       (slot_offer_gen[s]),
        .in_free             (in_free[s]),
        .in_freed_select     (in_freed_select[s]),
        .out_freed_tenant    (slot_freed_tenant[s]),
        .out_write_req       (out_write_req[s]),
        .in_write_pick       (in_write_pick[s]),
        .in_job_select       (in_job_select[s]),
        .out_job_empty       (slot_job_empty[s]),
        .out_job_info        (slot_job_info[s]),
        .out_aborting        (out_aborting[s]),
        .in_abort_pick       (in_abort_pick[s]),
        .in_abort_select     (in_abort_select[s]),
        .out_abort_gen       (slot_abort_gen[s]),
        .out_abort_unread    (slot_abort_unread[s]),
        .out_abort_cause     (slot_abort_cause[s]),
        .out_abort_dest_valid(slot_abort_dest_valid[s]),
        .out_abort_dest      (slot_abort_dest[s]),
        .out_abort_info      (slot_abort_info[s]),
        .out_stop            (out_stop[s]),
        .out_stop_send       (out_stop_send[s]),
        .in_stop_grant       (in_stop_grant[s]),
        .out_stop_tenant     (slot_stop_tenant[s]),
        .out_det_hold        (out_det_hold[s]),
        .in_pop              (in_pop[s]),
        .in_pop_done         (in_pop_done)
    );
  end

  // READ PORTS
  always_comb begin
    out_end_det = slot_end_det != '0;
    out_end_tenant = '0;
    out_lane_take = '0;
    out_lane_det = '0;
    out_lane_last = '0;
    out_lane_written = '0;
    out_offer_gen = '0;
    out_freed_tenant = '0;
    out_job_empty = slot_job_empty != '0;
    out_job_info = '0;
    out_abort_gen = '0;
    out_abort_unread = '0;
    out_abort_cause = '0;
    out_abort_dest_valid = slot_abort_dest_valid != '0;
    out_abort_dest = '0;
    out_abort_info = '0;
    out_stop_tenant = '0;
    for (int s = 0; s < MG_GROUP_SLOTS; s++) begin
      out_end_tenant = out_end_tenant | slot_end_tenant[s];
      out_lane_take = out_lane_take | slot_lane_take[s];
      out_lane_det = out_lane_det | slot_lane_det[s];
      out_lane_last = out_lane_last | slot_lane_last[s];
      out_lane_written = out_lane_written | slot_lane_written[s];
      out_offer_gen = out_offer_gen | slot_offer_gen[s];
      out_freed_tenant = out_freed_tenant | slot_freed_tenant[s];
      out_job_info = out_job_info | slot_job_info[s];
      out_abort_gen = out_abort_gen | slot_abort_gen[s];
      out_abort_unread = out_abort_unread | slot_abort_unread[s];
      out_abort_cause = out_abort_cause | slot_abort_cause[s];
      out_abort_dest = out_abort_dest | slot_abort_dest[s];
      out_abort_info = out_abort_info | slot_abort_info[s];
      out_stop_tenant = out_stop_tenant | slot_stop_tenant[s];
    end
  end

endmodule
