// Host DDR5 controller model joining one channel port to the packet ports of two ranks.
module tb_cp_ctl
  import cnmp_pkg::*;
(
    input logic clk,

    // CHANNEL PORT
    input  logic      host_ctl_req_valid,
    output logic      ctl_host_req_ready,
    input  chan_req_t host_ctl_req,
    output logic      ctl_host_rsp_valid,
    output chan_rsp_t ctl_host_rsp,

    // RANK PACKET PORTS
    output logic        [RANKS_PER_CHANNEL-1:0]                ctl_rank_pkt_wr_valid,
    output pkt_hdr_t    [RANKS_PER_CHANNEL-1:0]                ctl_rank_pkt_wr_hdr,
    output logic        [RANKS_PER_CHANNEL-1:0][PAYLOAD_W-1:0] ctl_rank_pkt_wr_payload,
    output logic        [RANKS_PER_CHANNEL-1:0]                ctl_rank_pkt_rd_valid,
    output pkt_rd_req_t [RANKS_PER_CHANNEL-1:0]                ctl_rank_pkt_rd_req,
    input  logic        [RANKS_PER_CHANNEL-1:0]                rank_ctl_pkt_rsp_valid,
    input  rsp_hdr_t    [RANKS_PER_CHANNEL-1:0]                rank_ctl_pkt_rsp_hdr,
    input  logic        [RANKS_PER_CHANNEL-1:0][PAYLOAD_W-1:0] rank_ctl_pkt_rsp_payload,
    input  logic        [RANKS_PER_CHANNEL-1:0]                rank_rst_n,

    // WINDOWS
    output logic [RANKS_PER_CHANNEL-1:0] ctl_rank_win_grant,
    output logic [RANKS_PER_CHANNEL-1:0] ctl_rank_win_close,
    input  logic [RANKS_PER_CHANNEL-1:0] rank_ctl_win_released
);

  typedef enum int {
    WIN_IDLE,
    WIN_OPEN,
    WIN_CLOSING
  } win_state_e;

  // KNOBS
  int unsigned ready_percent = 100;
  bit win_enable[RANKS_PER_CHANNEL];
  bit rsp_hold[RANKS_PER_CHANNEL];  // responses of the rank wait in its queue

  // STATE
  chan_rsp_t rsp_queue[RANKS_PER_CHANNEL][$];
  win_state_e win_state[RANKS_PER_CHANNEL];
  int unsigned win_age[RANKS_PER_CHANNEL];
  int unsigned rsp_turn;
  int unsigned requests[RANKS_PER_CHANNEL];
  int unsigned max_latency;
  longint unsigned cycle;

  initial begin
    ctl_host_req_ready = 1'b0;
    ctl_host_rsp_valid = 1'b0;
    ctl_host_rsp = '0;
    ctl_rank_win_grant = '0;
    ctl_rank_win_close = '0;
    rsp_turn = 0;
    cycle = 0;
    for (int r = 0; r < RANKS_PER_CHANNEL; r++) begin
      win_enable[r] = 1;
      rsp_hold[r] = 0;
      win_state[r] = WIN_IDLE;
      win_age[r] = 0;
      requests[r] = 0;
    end
  end

  // The request moves to its rank's packet port in the cycle it is accepted.
  always_comb begin
    for (int r = 0; r < RANKS_PER_CHANNEL; r++) begin
      ctl_rank_pkt_wr_valid[r] = host_ctl_req_valid && ctl_host_req_ready && host_ctl_req.write
          && host_ctl_req.rank == 1'(r);
      ctl_rank_pkt_wr_hdr[r] = host_ctl_req.hdr;
      ctl_rank_pkt_wr_payload[r] = host_ctl_req.payload;
      ctl_rank_pkt_rd_valid[r] = host_ctl_req_valid && ctl_host_req_ready && !host_ctl_req.write
          && host_ctl_req.rank == 1'(r);
      ctl_rank_pkt_rd_req[r] = host_ctl_req.rd_req;
    end
  end

  always @(posedge clk) begin
    cycle++;
    for (int r = 0; r < RANKS_PER_CHANNEL; r++) begin
      if (ctl_rank_pkt_wr_valid[r] || ctl_rank_pkt_rd_valid[r]) begin
        requests[r]++;
      end
      // A rank in reset answers no read. Its outputs are dropped then, because before the first
      // edge they can still hold their random initial values.
      if (rank_ctl_pkt_rsp_valid[r] && rank_rst_n[r]) begin
        rsp_queue[r].push_back('{rank: 1'(r), hdr: rank_ctl_pkt_rsp_hdr[r],
                               payload: rank_ctl_pkt_rsp_payload[r]});
      end
    end
  end

  // Responses of the two ranks share the channel, one per cycle in turn.
  always @(negedge clk) begin
    int unsigned pick;
    ctl_host_rsp_valid = 1'b0;
    for (int i = 0; i < RANKS_PER_CHANNEL; i++) begin
      pick = (rsp_turn + i) % RANKS_PER_CHANNEL;
      if (!ctl_host_rsp_valid && !rsp_hold[pick] && rsp_queue[pick].size() > 0) begin
        ctl_host_rsp_valid = 1'b1;
        ctl_host_rsp = rsp_queue[pick].pop_front();
        rsp_turn = pick + 1;
      end
    end
    ctl_host_req_ready = ($urandom_range(99) < ready_percent);
  end

  // WINDOWS
  always @(negedge clk) begin
    for (int r = 0; r < RANKS_PER_CHANNEL; r++) begin
      win_age[r]++;
      case (win_state[r])
        WIN_IDLE: begin
          if (win_enable[r] && rank_ctl_win_released[r]) begin
            ctl_rank_win_grant[r] = 1'b1;
            win_state[r] = WIN_OPEN;
            win_age[r] = 0;
          end
        end
        WIN_OPEN: begin
          if (!win_enable[r] && win_age[r] > 4) begin
            ctl_rank_win_close[r] = 1'b1;
            win_state[r] = WIN_CLOSING;
          end
        end
        default: begin
          if (rank_ctl_win_released[r]) begin
            ctl_rank_win_grant[r] = 1'b0;
            ctl_rank_win_close[r] = 1'b0;
            win_state[r] = WIN_IDLE;
          end
        end
      endcase
    end
  end

endmodule
