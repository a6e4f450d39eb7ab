// Window controller shared by the two subchannel schedulers.
module cnmp_rank_window
  import cnmp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // CONFIGURATION
    // Only tRP is used here.
    /* verilator lint_off UNUSEDSIGNAL */
    input rank_cfg_t regs_cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    // CONTROLLER HANDSHAKE
    input  logic ctl_rank_win_grant,
    input  logic ctl_rank_win_close,
    output logic rank_ctl_win_released,

    // SUBCHANNEL SCHEDULERS
    output logic [NUM_SUBCH-1:0] win_ds_open,
    output logic [NUM_SUBCH-1:0] win_ds_act_allow,
    output logic [NUM_SUBCH-1:0] win_ds_prea_req,
    input  logic [NUM_SUBCH-1:0] ds_win_prea_ready,
    input  logic [NUM_SUBCH-1:0] ds_win_prea_issued
);

  typedef enum logic [2:0] {
    WIN_IDLE    = 3'd0,  // released, waiting for a grant
    WIN_OPEN    = 3'd1,
    WIN_CLOSING = 3'd2,  // no ACT, waiting for tRAS and PREA
    WIN_RP      = 3'd3,  // PREA issued on both, waiting for tRP
    WIN_DRAIN   = 3'd4   // released, waiting for the grant to drop
  } win_state_e;

  win_state_e state_q;
  win_state_e state_d;
  logic released_q;
  logic released_d;
  logic [NUM_SUBCH-1:0] prea_done_q;
  logic [NUM_SUBCH-1:0] prea_done_d;
  logic [TIMING_W-1:0] t_rp_q;
  logic [TIMING_W-1:0] rp_count_q;
  logic rp_load;
  logic rp_count_en;
  logic prea_all_done;

  // LOCAL CONFIGURATION
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      t_rp_q <= DEFAULT_TIMING.t_rp;
    end else begin
      t_rp_q <= regs_cfg.timing.t_rp;
    end
  end

  // SCHEDULER CONTROLS
  // ACT is gated with the raw close input, because no ACT may issue in the cycle in
  // which close is first sampled.
  always_comb begin
    for (int s = 0; s < NUM_SUBCH; s++) begin
      win_ds_open[s] = ((state_q == WIN_OPEN) || (state_q == WIN_CLOSING)) && !prea_done_q[s];
      win_ds_act_allow[s] = (state_q == WIN_OPEN) && !ctl_rank_win_close;
      win_ds_prea_req[s] = (state_q == WIN_CLOSING) && (&ds_win_prea_ready) && !prea_done_q[s];
    end
  end

  assign prea_done_d   = prea_done_q | ds_win_prea_issued;
  assign prea_all_done = &prea_done_d;

  // STATE
  always_comb begin
    state_d = state_q;
    released_d = released_q;
    rp_load = 1'b0;
    case (state_q)
      WIN_IDLE: begin
        if (ctl_rank_win_grant) begin
          state_d = WIN_OPEN;
          released_d = 1'b0;
        end
      end
      WIN_OPEN: begin
        if (ctl_rank_win_close) state_d = WIN_CLOSING;
      end
      WIN_CLOSING: begin
        if (prea_all_done) begin
          if (t_rp_q <= TIMING_W'(1)) begin
            state_d = WIN_DRAIN;
            released_d = 1'b1;
          end else begin
            state_d = WIN_RP;
            rp_load = 1'b1;
          end
        end
      end
      WIN_RP: begin
        if (rp_count_q <= TIMING_W'(1)) begin
          state_d = WIN_DRAIN;
          released_d = 1'b1;
        end
      end
      WIN_DRAIN: begin
        if (!ctl_rank_win_grant) state_d = WIN_IDLE;
      end
      default: begin
        state_d = WIN_DRAIN;
        released_d = 1'b1;
      end
    endcase
  end

  assign rp_count_en = rp_load || (state_q == WIN_RP);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= WIN_IDLE;
      released_q <= 1'b1;
      prea_done_q <= '0;
      rp_count_q <= '0;
    end else begin
      state_q <= state_d;
      released_q <= released_d;
      if (state_q == WIN_IDLE) begin
        prea_done_q <= '0;
      end else if (state_q == WIN_CLOSING) begin
        prea_done_q <= prea_done_d;
      end
      if (rp_count_en) begin
        rp_count_q <= rp_load ? t_rp_q - TIMING_W'(1) : rp_count_q - TIMING_W'(1);
      end
    end
  end

  assign rank_ctl_win_released = released_q;

endmodule
