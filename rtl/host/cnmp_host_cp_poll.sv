// Link start, status polling, credits, rank register access and teardown for one rank.
module cnmp_host_cp_poll
  import cnmp_pkg::*;
  import cnmp_host_cp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // CONFIGURATION
    input logic                   present,
    input logic [           15:0] regs_poll_interval,
    input logic [NUM_TENANTS-1:0] regs_teardown,

    // WORK
    input logic                   slots_busy,
    input logic                   slots_link_hold,   // link reports or old packets still queued
    input logic [NUM_TENANTS-1:0] tenant_quiet,      // nothing of the tenant left to send
    input logic                   send_instr_valid,
    input logic [   TENANT_W-1:0] send_instr_tenant,

    // RESPONSES
    input  logic    rsp_seen,  // any response of this rank
    input  logic    read_lost,  // reads in flight given up after a rank reset
    input  logic    status_valid,
    // verilator lint_off UNUSEDSIGNAL
    // Completion, free and term fields go to the slot table instead.
    input  status_t status,
    // verilator lint_on UNUSEDSIGNAL
    output logic    poll_status_good,
    output logic    poll_drain,

    // LINK
    output logic poll_link_up_q,
    output logic poll_link_restart,
    output logic poll_link_done,

    // REQUESTS
    output logic     poll_ctl_valid,
    output pkt_hdr_t poll_ctl_hdr,
    input  logic     poll_ctl_take,
    output logic     poll_status_valid,
    input  logic     poll_status_take,

    // TEARDOWN
    output logic                   poll_tenant_fence_valid,
    output logic [   TENANT_W-1:0] poll_tenant_fence_tenant,
    output logic [NUM_TENANTS-1:0] poll_tenant_idle,

    // CREDITS
    output logic                poll_credit_valid,
    output logic [TENANT_W-1:0] poll_credit_tenant,
    output logic [CREDIT_W-1:0] poll_credit_count,
    input  logic                poll_credit_take,

    // RANK REGISTERS
    input  logic                  rreg_start,
    input  logic                  rreg_write,
    input  logic [REG_ADDR_W-1:0] rreg_addr,
    input  logic [REG_DATA_W-1:0] rreg_wdata,
    output logic                  poll_rreg_done,
    output logic [REG_DATA_W-1:0] poll_rreg_rdata
);

  typedef enum logic [1:0] {
    RREG_IDLE = 2'd0,
    RREG_SEND = 2'd1,
    RREG_WAIT = 2'd2   // register read sent, polling for a new reg_rd_seq
  } rreg_state_e;

  typedef enum logic [1:0] {
    TD_IDLE = 2'd0,
    TD_SEND = 2'd1,  // abort tenant due
    TD_SENT = 2'd2,  // waiting for a status issued after it to show the tenant idle
    TD_DONE = 2'd3
  } td_state_e;

  localparam int SeqWidth = 8;

  link_state_e link_q;
  logic [CP_DRAIN_W-1:0] drain_count_q;
  logic [EPOCH_W-1:0] epoch_q;
  logic [EPOCH_W-1:0] epoch_next;
  logic clean;
  logic status_fresh_q;  // the status read in flight was issued after reset rank took effect
  logic [CP_TAG_SETTLE_W-1:0] settle_q;
  logic stale_tag;

  logic [15:0] poll_count_q;
  logic [15:0] poll_count_step;
  logic poll_due_q;  // the next status poll may go out
  logic poll_due_taken;
  logic poll_due_step;
  logic status_busy_q;
  logic status_after_rreg_q;
  logic [NUM_TENANTS-1:0] status_after_td_q;
  logic work;

  logic [NUM_TENANTS-1:0][CREDIT_W-1:0] target_q;
  logic [NUM_TENANTS-1:0][CREDIT_W-1:0] seen_q;
  logic [NUM_TENANTS-1:0][CREDIT_W-1:0] sent_q;
  logic [NUM_TENANTS-1:0] credit_pend;
  logic credit_out;

  rreg_state_e rreg_q;
  logic rreg_write_q;
  logic [REG_ADDR_W-1:0] rreg_addr_q;
  logic [REG_DATA_W-1:0] rreg_wdata_q;
  logic [SeqWidth-1:0] seq_base_q;
  logic rreg_ctl;
  logic rreg_finish;

  td_state_e [NUM_TENANTS-1:0] td_q;
  logic [NUM_TENANTS-1:0] td_send;
  logic [TENANT_W-1:0] td_idx;
  logic td_valid;
  logic td_ctl;
  logic td_busy;

  // LINK STATE
  assign epoch_next = (epoch_q == '1) ? EPOCH_W'(1) : epoch_q + 1'b1;
  assign clean = status_fresh_q && status.epoch == epoch_q && &status.slot_free
      && &status.fifo_empty;
  assign poll_drain = link_q == LINK_DRAIN;
  assign poll_status_good = status_valid && link_q == LINK_UP && status.epoch == epoch_q;
  assign poll_link_restart = (status_valid && link_q == LINK_UP && status.epoch != epoch_q)
      || (read_lost && link_q != LINK_DRAIN);
  assign poll_link_done = status_valid && link_q == LINK_WAIT && clean && !slots_link_hold;

  // A rank reset after reset rank clears the link tag again, so reset rank is sent anew.
  assign stale_tag = status_valid && link_q == LINK_WAIT && status_fresh_q
      && status.epoch != epoch_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_q <= LINK_DRAIN;
      drain_count_q <= '0;
      epoch_q <= '0;
      poll_link_up_q <= 1'b0;
    end else if (read_lost) begin
      link_q <= LINK_DRAIN;
      drain_count_q <= '0;
      poll_link_up_q <= 1'b0;
    end else begin
      case (link_q)
        LINK_DRAIN: begin
          if (rsp_seen) begin
            drain_count_q <= '0;
          end else if (drain_count_q == CP_DRAIN_W'(CP_DRAIN_CYCLES - 1)) begin
            link_q <= LINK_OFF;
          end else begin
            drain_count_q <= drain_count_q + 1'b1;
          end
        end
        LINK_OFF: begin
          if (present) begin
            link_q <= LINK_RESET;
          end
        end
        LINK_RESET: begin
          if (poll_ctl_take) begin
            link_q  <= LINK_WAIT;
            epoch_q <= epoch_next;
          end
        end
        LINK_WAIT: begin
          if (poll_link_done) begin
            link_q <= LINK_UP;
            poll_link_up_q <= 1'b1;
          end else if (stale_tag) begin
            link_q <= LINK_RESET;
          end
        end
        LINK_UP: begin
          if (poll_link_restart) begin
            link_q <= LINK_RESET;
            poll_link_up_q <= 1'b0;
          end
        end
        default: link_q <= LINK_DRAIN;
      endcase
    end
  end

  // POLL TIMER
  // The interval compare is made a cycle ahead on the next count, to keep it off the request
  // select. It is 17 bits wide, so a count held at its maximum still polls.
  assign work = link_q == LINK_WAIT
      || (link_q == LINK_UP && (slots_busy || credit_out || rreg_q == RREG_WAIT || td_busy));
  assign poll_status_valid = poll_due_q && work && !status_busy_q;

  assign poll_count_step = (poll_count_q != '1) ? poll_count_q + 1'b1 : poll_count_q;
  assign poll_due_taken = regs_poll_interval <= 16'd1;
  assign poll_due_step = 17'(poll_count_step) + 17'd1 >= 17'(regs_poll_interval);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      poll_count_q  <= '0;
      poll_due_q    <= 1'b0;
      status_busy_q <= 1'b0;
    end else begin
      if (poll_status_take) begin
        poll_count_q <= '0;
        poll_due_q   <= poll_due_taken;
      end else begin
        poll_count_q <= poll_count_step;
        poll_due_q   <= poll_due_step;
      end
      if (read_lost) begin
        status_busy_q <= 1'b0;
      end else if (poll_status_take) begin
        status_busy_q <= 1'b1;
      end else if (status_valid) begin
        status_busy_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_fresh_q <= 1'b0;
      settle_q <= '0;
    end else begin
      if (poll_status_take) begin
        status_fresh_q <= link_q == LINK_WAIT && settle_q == CP_TAG_SETTLE_W'(CP_TAG_SETTLE);
      end
      if (link_q == LINK_RESET && poll_ctl_take) begin
        settle_q <= '0;
      end else if (settle_q != CP_TAG_SETTLE_W'(CP_TAG_SETTLE)) begin
        settle_q <= settle_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (poll_status_take) begin
      status_after_rreg_q <= rreg_q == RREG_WAIT;
      for (int t = 0; t < NUM_TENANTS; t++) begin
        status_after_td_q[t] <= td_q[t] == TD_SENT;
      end
    end
  end

  // CREDITS
  always_comb begin
    credit_out = 1'b0;
    for (int t = 0; t < NUM_TENANTS; t++) begin
      credit_pend[t] = target_q[t] != seen_q[t] && link_q == LINK_UP;
      credit_out = credit_out || sent_q[t] != target_q[t];
    end
  end

  cnmp_prio_enc #(
      .N(NUM_TENANTS)
  ) u_credit_pick (
      .in_req   (credit_pend),
      .out_idx  (poll_credit_tenant),
      .out_valid(poll_credit_valid)
  );

  assign poll_credit_count = target_q[poll_credit_tenant] - seen_q[poll_credit_tenant];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      target_q <= '0;
      seen_q   <= '0;
      sent_q   <= '0;
    end else if (poll_link_done) begin
      target_q <= status.credits;
      seen_q   <= status.credits;
      sent_q   <= status.credits;
    end else begin
      if (poll_status_good) begin
        target_q <= status.credits;
      end
      if (poll_credit_valid && poll_credit_take) begin
        seen_q[poll_credit_tenant] <= target_q[poll_credit_tenant];
      end
      if (send_instr_valid) begin
        sent_q[send_instr_tenant] <= sent_q[send_instr_tenant] + 1'b1;
      end
    end
  end

  // RANK REGISTERS
  assign rreg_ctl = rreg_q == RREG_SEND && link_q == LINK_UP;
  assign rreg_finish = status_valid && rreg_q == RREG_WAIT && status_after_rreg_q
      && status.reg_rd_seq != seq_base_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rreg_q <= RREG_IDLE;
      seq_base_q <= '0;
      poll_rreg_done <= 1'b0;
    end else begin
      poll_rreg_done <= 1'b0;
      // The base follows every status except those that can show the read in flight.
      if (status_valid && !(rreg_q == RREG_WAIT && status_after_rreg_q && !rreg_finish)) begin
        seq_base_q <= status.reg_rd_seq;
      end
      case (rreg_q)
        RREG_IDLE: begin
          if (rreg_start) begin
            rreg_q <= RREG_SEND;
          end
        end
        RREG_SEND: begin
          if (poll_ctl_take && rreg_ctl) begin
            rreg_q <= rreg_write_q ? RREG_IDLE : RREG_WAIT;
            poll_rreg_done <= rreg_write_q;
          end
        end
        RREG_WAIT: begin
          if (rreg_finish) begin
            rreg_q <= RREG_IDLE;
            poll_rreg_done <= 1'b1;
          end
        end
        default: rreg_q <= RREG_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (rreg_q == RREG_IDLE && rreg_start) begin
      rreg_write_q <= rreg_write;
      rreg_addr_q  <= rreg_addr;
      rreg_wdata_q <= rreg_wdata;
    end
    if (poll_ctl_take && rreg_ctl && rreg_write_q) begin
      poll_rreg_rdata <= '0;
    end else if (rreg_finish) begin
      poll_rreg_rdata <= status.reg_rd_data;
    end
  end

  // TEARDOWN
  always_comb begin
    td_busy = 1'b0;
    for (int t = 0; t < NUM_TENANTS; t++) begin
      td_send[t] = td_q[t] == TD_SEND;
      td_busy = td_busy || td_q[t] == TD_SEND || td_q[t] == TD_SENT;
    end
  end

  cnmp_prio_enc #(
      .N(NUM_TENANTS)
  ) u_td_pick (
      .in_req   (td_send),
      .out_idx  (td_idx),
      .out_valid(td_valid)
  );

  assign td_ctl = td_valid && link_q == LINK_UP && !poll_link_restart && !rreg_ctl;
  assign poll_tenant_fence_valid = poll_ctl_take && td_ctl;
  assign poll_tenant_fence_tenant = td_idx;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      td_q <= '{default: TD_IDLE};
    end else begin
      for (int t = 0; t < NUM_TENANTS; t++) begin
        case (td_q[t])
          TD_IDLE: begin
            if (regs_teardown[t] && tenant_quiet[t]) begin
              td_q[t] <= TD_SEND;
            end
          end
          TD_SEND: begin
            // A link start frees every slot and FIFO at the rank, which covers the abort.
            if (link_q != LINK_UP) begin
              td_q[t] <= TD_DONE;
            end else if (poll_tenant_fence_valid && td_idx == TENANT_W'(t)) begin
              td_q[t] <= TD_SENT;
            end
          end
          TD_SENT: begin
            if (link_q != LINK_UP) begin
              td_q[t] <= TD_DONE;
            end else if (poll_status_good && status_after_td_q[t] && status.tenant_idle[t]) begin
              td_q[t] <= TD_DONE;
            end
          end
          TD_DONE: begin
            if (!regs_teardown[t]) begin
              td_q[t] <= TD_IDLE;
            end
          end
          default: td_q[t] <= TD_IDLE;
        endcase
      end
    end
  end

  always_comb begin
    for (int t = 0; t < NUM_TENANTS; t++) begin
      poll_tenant_idle[t] = td_q[t] == TD_DONE;
    end
  end

  // CONTROL PACKETS
  always_comb begin
    poll_ctl_hdr   = '0;
    poll_ctl_valid = 1'b0;
    if (link_q == LINK_RESET) begin
      poll_ctl_valid = 1'b1;
      poll_ctl_hdr.pkt_type = PKT_RESET_RANK;
      poll_ctl_hdr.epoch = epoch_next;
    end else if (rreg_ctl) begin
      poll_ctl_valid = 1'b1;
      poll_ctl_hdr.pkt_type = rreg_write_q ? PKT_REG_WR : PKT_REG_RD;
      poll_ctl_hdr.reg_addr = rreg_addr_q;
      poll_ctl_hdr.reg_data = rreg_write_q ? rreg_wdata_q : '0;
    end else if (td_ctl) begin
      poll_ctl_valid = 1'b1;
      poll_ctl_hdr.pkt_type = PKT_ABORT_TENANT;
      poll_ctl_hdr.tenant = td_idx;
    end
  end

endmodule
