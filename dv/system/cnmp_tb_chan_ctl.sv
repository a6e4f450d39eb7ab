module cnmp_tb_chan_ctl
  import cnmp_pkg::*;
  import cnmp_tb_pkg::*;
#(
    parameter int CHANNEL = 0,
    parameter int RANKS = 2  // ranks fitted on this channel, 1 or 2
) (
    input logic clk,
    input logic rst_n,

    input logic host_ctl_req_valid,
    output logic ctl_host_req_ready,
    input chan_req_t host_ctl_req,
    output logic ctl_host_rsp_valid,
    output chan_rsp_t ctl_host_rsp,

    output logic [RANKS_PER_CHANNEL-1:0] ctl_rank_pkt_wr_valid,
    output pkt_hdr_t [RANKS_PER_CHANNEL-1:0] ctl_rank_pkt_wr_hdr,
    output logic [RANKS_PER_CHANNEL-1:0][PAYLOAD_W-1:0] ctl_rank_pkt_wr_payload,
    output logic [RANKS_PER_CHANNEL-1:0] ctl_rank_pkt_rd_valid,
    output pkt_rd_req_t [RANKS_PER_CHANNEL-1:0] ctl_rank_pkt_rd_req,
    input logic [RANKS_PER_CHANNEL-1:0] rank_ctl_pkt_rsp_valid,
    input rsp_hdr_t [RANKS_PER_CHANNEL-1:0] rank_ctl_pkt_rsp_hdr,
    input logic [RANKS_PER_CHANNEL-1:0][PAYLOAD_W-1:0] rank_ctl_pkt_rsp_payload,
    output logic [RANKS_PER_CHANNEL-1:0] ctl_rank_win_grant,
    output logic [RANKS_PER_CHANNEL-1:0] ctl_rank_win_close,
    input logic [RANKS_PER_CHANNEL-1:0] rank_ctl_win_released
);

  typedef enum int {
    WIN_IDLE,
    WIN_OPEN,
    WIN_CLOSING,
    WIN_GAP
  } win_state_e;

  // SETTINGS
  int unsigned ready_percent = 80;
  int unsigned window_open_cycles = 0;  // 0 keeps every window open
  int unsigned window_gap_cycles = 200;
  bit hold_closed[RANKS_PER_CHANNEL] = '{default: 1'b0};  // closes the rank's window and keeps it closed while set

  // STATE
  chan_rsp_t rsp_queue[$];
  longint unsigned read_issued[RANKS_PER_CHANNEL][$];
  win_state_e win_state[RANKS_PER_CHANNEL];
  longint unsigned win_timer[RANKS_PER_CHANNEL];

  // COUNTS
  int unsigned writes_done[RANKS_PER_CHANNEL];
  int unsigned reads_done[RANKS_PER_CHANNEL];
  int unsigned windows_closed[RANKS_PER_CHANNEL];
  int unsigned read_latency_max;
  int unsigned rsp_queue_max;

  // PACKET FORWARDING
  logic req_take;
  assign req_take = host_ctl_req_valid && ctl_host_req_ready;

  always_comb begin
    for (int r = 0; r < RANKS_PER_CHANNEL; r++) begin
      ctl_rank_pkt_wr_valid[r] = req_take && host_ctl_req.write && host_ctl_req.rank == r[0];
      ctl_rank_pkt_wr_hdr[r] = host_ctl_req.hdr;
      ctl_rank_pkt_wr_payload[r] = host_ctl_req.payload;
      ctl_rank_pkt_rd_valid[r] = req_take && !host_ctl_req.write && host_ctl_req.rank == r[0];
      ctl_rank_pkt_rd_req[r] = host_ctl_req.rd_req;
    end
  end

  function automatic bit chance(int unsigned percent);
    return $urandom_range(99, 0) < percent;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_queue.delete();
      foreach (read_issued[r]) read_issued[r].delete();
      ctl_host_req_ready <= 1'b0;
      ctl_host_rsp_valid <= 1'b0;
      ctl_host_rsp <= '0;
    end else begin
      // Requests
      if (req_take) begin
        int r;
        r = int'(host_ctl_req.rank);
        if (r >= RANKS) tb_fail($sformatf("chan %0d: request to rank %0d, which is not fitted", CHANNEL, r));
        else if (host_ctl_req.write) writes_done[r]++;
        else begin
          read_issued[r].push_back(cycle);
          if (read_issued[r].size() > PKT_RD_OUTSTANDING)
            tb_fail($sformatf("chan %0d rank %0d: %0d reads in flight, limit %0d", CHANNEL, r,
                              read_issued[r].size(), PKT_RD_OUTSTANDING));
        end
      end
      ctl_host_req_ready <= chance(ready_percent);

      // Responses of both ranks queue up, one goes to the host per cycle
      for (int r = 0; r < RANKS; r++) begin
        if (rank_ctl_pkt_rsp_valid[r]) begin
          chan_rsp_t rsp;
          if (read_issued[r].size() == 0) begin
            tb_fail($sformatf("chan %0d rank %0d: response without a read", CHANNEL, r));
          end else begin
            longint unsigned latency;
            latency = cycle - read_issued[r].pop_front();
            if (latency > read_latency_max) read_latency_max = int'(latency);
            if (latency > PKT_RD_LATENCY_MAX)
              tb_fail($sformatf("chan %0d rank %0d: read latency %0d, limit %0d", CHANNEL, r, latency,
                                PKT_RD_LATENCY_MAX));
          end
          rsp.rank = r[0];
          rsp.hdr = rank_ctl_pkt_rsp_hdr[r];
          rsp.payload = rank_ctl_pkt_rsp_payload[r];
          rsp_queue.push_back(rsp);
          reads_done[r]++;
        end
      end
      if (rsp_queue.size() > rsp_queue_max) rsp_queue_max = rsp_queue.size();
      if (rsp_queue.size() != 0) begin
        ctl_host_rsp_valid <= 1'b1;
        ctl_host_rsp <= rsp_queue.pop_front();
      end else begin
        ctl_host_rsp_valid <= 1'b0;
      end
    end
  end

  // WINDOWS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int r = 0; r < RANKS_PER_CHANNEL; r++) begin
        win_state[r] = WIN_IDLE;
        win_timer[r] = 0;
      end
      ctl_rank_win_grant <= '0;
      ctl_rank_win_close <= '0;
    end else begin
      for (int r = 0; r < RANKS; r++) begin
        win_timer[r]++;
        case (win_state[r])
          WIN_IDLE:
          if (win_timer[r] >= 8 && !hold_closed[r]) begin
            ctl_rank_win_grant[r] <= 1'b1;
            win_state[r] = WIN_OPEN;
            win_timer[r] = 0;
          end
          WIN_OPEN:
          if ((window_open_cycles != 0 && win_timer[r] >= window_open_cycles) || hold_closed[r]) begin
            ctl_rank_win_close[r] <= 1'b1;
            win_state[r] = WIN_CLOSING;
            win_timer[r] = 0;
          end
          WIN_CLOSING:
          if (rank_ctl_win_released[r]) begin
            ctl_rank_win_grant[r] <= 1'b0;
            ctl_rank_win_close[r] <= 1'b0;
            windows_closed[r]++;
            win_state[r] = WIN_GAP;
            win_timer[r] = 0;
          end
          default:
          if (win_timer[r] >= window_gap_cycles && !hold_closed[r]) begin
            ctl_rank_win_grant[r] <= 1'b1;
            win_state[r] = WIN_OPEN;
            win_timer[r] = 0;
          end
        endcase
      end
    end
  end

endmodule
