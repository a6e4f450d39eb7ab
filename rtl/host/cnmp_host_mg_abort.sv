// Merge abort sequencer: fences a bag's unread sources and frees its slot.
module cnmp_host_mg_abort
  import cnmp_pkg::*;
  import cnmp_host_mg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // SLOTS
    input  logic                         slots_ab_valid,
    input  mg_abort_info_t               slots_ab_info,
    output logic                         ab_slots_take,
    output logic                         ab_slots_free_valid,
    output logic           [MSLOT_W-1:0] ab_slots_free_slot,

    // CHANNEL PORTS
    output logic                           mg_cp_abort_valid,
    output host_abort_t                    mg_cp_abort,
    input  logic        [NUM_CHANNELS-1:0] cp_mg_abort_ack,

    // RESULT
    input  logic           mg_ab_hold,    // another unit frees a slot or counts a bag this cycle
    output logic           ab_bag_valid,
    output mg_bag_result_t ab_bag
);

  typedef enum logic [1:0] {
    AB_IDLE = 2'd0,
    AB_SEND = 2'd1,
    AB_ACK  = 2'd2,
    AB_DONE = 2'd3
  } state_e;

  state_e state_q;
  // verilator lint_off UNUSEDSIGNAL
  // The bag's op, length and output address do not matter to an abort.
  mg_abort_info_t info_q;
  // verilator lint_on UNUSEDSIGNAL
  logic [NUM_CHANNELS-1:0] need_q;
  logic [NUM_CHANNELS-1:0] acked_q;
  logic [NUM_CHANNELS-1:0] need;
  logic all_acked;
  logic finish;

  // A channel is named when either of its ranks holds an unread source.
  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      need[c] = slots_ab_info.unread[2*c] || slots_ab_info.unread[2*c+1];
    end
  end

  assign ab_slots_take = state_q == AB_IDLE && slots_ab_valid;
  assign all_acked = ((acked_q | cp_mg_abort_ack) & need_q) == need_q;
  assign finish = state_q == AB_DONE && !mg_ab_hold;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= AB_IDLE;
      need_q  <= '0;
      acked_q <= '0;
    end else begin
      unique case (state_q)
        AB_IDLE: begin
          if (slots_ab_valid) begin
            state_q <= AB_SEND;
            need_q  <= need;
            acked_q <= '0;
          end
        end
        AB_SEND: begin
          acked_q <= cp_mg_abort_ack & need_q;
          state_q <= (need_q == '0) ? AB_DONE : AB_ACK;
        end
        AB_ACK: begin
          acked_q <= (acked_q | cp_mg_abort_ack) & need_q;
          if (all_acked) begin
            state_q <= AB_DONE;
          end
        end
        AB_DONE: begin
          if (!mg_ab_hold) begin
            state_q <= AB_IDLE;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (ab_slots_take) begin
      info_q <= slots_ab_info;
    end
  end

  assign mg_cp_abort_valid = state_q == AB_SEND && need_q != '0;
  assign mg_cp_abort = '{
          tenant: info_q.info.tenant,
          merge_slot: info_q.slot,
          gen: info_q.gen,
          sources: info_q.unread
      };

  assign ab_slots_free_valid = finish;
  assign ab_slots_free_slot = info_q.slot;
  assign ab_bag_valid = finish;
  assign ab_bag = '{
          tenant: info_q.info.tenant,
          desc_slot: info_q.info.desc_slot,
          written: 1'b0,
          cause: info_q.cause,
          dest_valid: info_q.dest_valid,
          dest: info_q.dest,
          slot: info_q.slot,
          bag: info_q.info.bag
      };

endmodule
