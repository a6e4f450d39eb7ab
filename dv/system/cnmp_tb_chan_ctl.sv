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
  int unsigned window_open_jitter = 0;  // each window stays open up to this many cycles longer
  int unsigned hold_tenant = NUM_TENANTS;  // tenant whose chunk reads are held, none by default
  int unsigned hold_cycles = 0;  // cycles a chunk 0 read of that tenant waits before it is taken
  bit hold_closed[RANKS_PER_CHANNEL] = '{default: 1'b0};  // closes the rank's window and keeps it closed while set
  int unsigned rsp_delay_min = 0;  // cycles each response waits before it goes to the host, kept in order
  int unsigned rsp_delay_max = 0;
  bit meet_abort_tenant = 1'b0;  // abort tenant is taken with another tenant's chunk response
  int unsigned meet_cycles = 48;  // cycles abort tenant waits for such a response before it is taken
  int unsigned status_meet_rank = RANKS_PER_CHANNEL;  // rank whose tag 0 statuses are held with ready low
  int unsigned status_meet_cycles = 12;

  // STATE
  chan_rsp_t rsp_queue[$];
  longint unsigned rsp_due[$];  // cycle from which each queued response may go
  longint unsigned read_issued[RANKS_PER_CHANNEL][$];
  win_state_e win_state[RANKS_PER_CHANNEL];
  longint unsigned win_timer[RANKS_PER_CHANNEL];
  bit rank_held[RANKS_PER_CHANNEL];  // the rank is in reset and answers nothing
  int unsigned win_extra[RANKS_PER_CHANNEL];  // random part of the open window

  // COUNTS
  int unsigned writes_done[RANKS_PER_CHANNEL];
  int unsigned reads_done[RANKS_PER_CHANNEL];
  int unsigned windows_closed[RANKS_PER_CHANNEL];
  int unsigned read_latency_max;
  int unsigned rsp_queue_max;
  int unsigned reads_held;

  // SLOT OWNERS
  logic [TENANT_W-1:0] slot_owner[RANKS_PER_CHANNEL][RANK_SLOTS];  // from each bag's first packet
  bit slot_owned[RANKS_PER_CHANNEL][RANK_SLOTS];
  int unsigned hold_count;
  int unsigned meet_count;
  int unsigned status_wait;
  status_t status_shown[RANKS_PER_CHANNEL];  // last status printed under +verbose

  // PACKET FORWARDING
  // A held read keeps ready low while it waits, so every request behind it on the channel
  // waits as well, as behind a busy controller.
  logic req_take;
  logic req_ready_q;
  logic req_hold;
  logic req_meet_wait;
  logic rsp_other_chunk;

  always_comb begin
    req_hold = 1'b0;
    if (host_ctl_req_valid && !host_ctl_req.write && host_ctl_req.rd_req.kind == RD_CHUNK &&
        host_ctl_req.rd_req.chunk == '0 && hold_count < hold_cycles &&
        slot_owned[host_ctl_req.rank][host_ctl_req.rd_req.rank_slot] &&
        32'(slot_owner[host_ctl_req.rank][host_ctl_req.rd_req.rank_slot]) == hold_tenant)
      req_hold = 1'b1;
  end

  // Abort tenant waits for a cycle in which a chunk response of another tenant goes to the host
  always_comb begin
    rsp_other_chunk = ctl_host_rsp_valid && ctl_host_rsp.hdr.rsp_type == RSP_CHUNK &&
        ctl_host_rsp.hdr.tenant != host_ctl_req.hdr.tenant;
    req_meet_wait = meet_abort_tenant && host_ctl_req_valid && host_ctl_req.write &&
        host_ctl_req.hdr.pkt_type == PKT_ABORT_TENANT && meet_count < meet_cycles && !rsp_other_chunk;
  end

  assign ctl_host_req_ready = req_ready_q && !req_hold && !req_meet_wait;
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

  // RANK RESET
  // Reads in flight to a rank that is reset get no response, and its window ends at once.
  function automatic int unsigned hold_rank(int r);
    int unsigned lost = read_issued[r].size();
    rank_held[r] = 1;
    read_issued[r].delete();
    return lost;
  endfunction

  function automatic void release_rank(int r);
    rank_held[r] = 0;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    bit ready_draw;
    bit status_stall;
    if (!rst_n) begin
      rsp_queue.delete();
      rsp_due.delete();
      foreach (read_issued[r]) read_issued[r].delete();
      foreach (slot_owned[r, s]) slot_owned[r][s] <= 0;
      hold_count <= 0;
      meet_count <= 0;
      status_wait <= 0;
      req_ready_q <= 1'b0;
      ctl_host_rsp_valid <= 1'b0;
      ctl_host_rsp <= '0;
    end else begin
      // Requests
      if (req_take) begin
        int r;
        r = int'(host_ctl_req.rank);
        if (r >= RANKS) tb_fail($sformatf("chan %0d: request to rank %0d, which is not fitted", CHANNEL, r));
        else if (host_ctl_req.write) begin
          writes_done[r]++;
          if (host_ctl_req.hdr.pkt_type == PKT_INSTR && host_ctl_req.hdr.first) begin
            slot_owner[r][host_ctl_req.hdr.rank_slot] <= host_ctl_req.hdr.tenant;
            slot_owned[r][host_ctl_req.hdr.rank_slot] <= 1;
          end
          if (verbose)
            $display("%0d chan %0d rank %0d: packet type %0d tenant %0d slot %0d merge %0d gen %0d det %0d first %0d last %0d abort %0d count %0d",
                     cycle, CHANNEL, r, host_ctl_req.hdr.pkt_type, host_ctl_req.hdr.tenant, host_ctl_req.hdr.rank_slot,
                     host_ctl_req.hdr.merge_slot, host_ctl_req.hdr.gen, host_ctl_req.hdr.det, host_ctl_req.hdr.first,
                     host_ctl_req.hdr.last, host_ctl_req.hdr.abort_bag, host_ctl_req.hdr.count);
        end else if (!rank_held[r]) begin
          read_issued[r].push_back(cycle);
          if (read_issued[r].size() > PKT_RD_OUTSTANDING)
            tb_fail($sformatf("chan %0d rank %0d: %0d reads in flight, limit %0d", CHANNEL, r,
                              read_issued[r].size(), PKT_RD_OUTSTANDING));
        end
      end
      // Nonblocking, so that ready changes only after every process has sampled it
      if (req_take) hold_count <= 0;
      else if (req_hold) begin
        if (hold_count == 0) reads_held++;
        hold_count <= hold_count + 1;
      end
      if (req_take) meet_count <= 0;
      else if (req_meet_wait) meet_count <= meet_count + 1;
      ready_draw = chance(ready_percent);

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
          if (verbose && rank_ctl_pkt_rsp_hdr[r].rsp_type != RSP_STATUS)
            $display("%0d chan %0d rank %0d: response type %0d tenant %0d slot %0d merge %0d gen %0d chunk %0d term %0d seq %0d error %0d cause %0d",
                     cycle, CHANNEL, r, rank_ctl_pkt_rsp_hdr[r].rsp_type, rank_ctl_pkt_rsp_hdr[r].tenant,
                     rank_ctl_pkt_rsp_hdr[r].rank_slot, rank_ctl_pkt_rsp_hdr[r].merge_slot, rank_ctl_pkt_rsp_hdr[r].gen,
                     rank_ctl_pkt_rsp_hdr[r].chunk, rank_ctl_pkt_rsp_hdr[r].term, rank_ctl_pkt_rsp_hdr[r].term_seq,
                     rank_ctl_pkt_rsp_hdr[r].error, rank_ctl_pkt_rsp_hdr[r].cause);
          if (verbose && rank_ctl_pkt_rsp_hdr[r].rsp_type == RSP_STATUS) begin
            status_t status;
            status = status_t'(rank_ctl_pkt_rsp_payload[r][$bits(status_t)-1:0]);
            status.reg_rd_seq = '0;
            status.reg_rd_addr = '0;
            status.reg_rd_data = '0;
            if (status !== status_shown[r])
              $display("%0d chan %0d rank %0d: status free %h complete %h idle %h fifo_empty %h term_avail %h", cycle,
                       CHANNEL, r, status.slot_free, status.slot_complete, status.tenant_idle, status.fifo_empty,
                       status.term_avail);
            status_shown[r] = status;
          end
          rsp.rank = r[0];
          rsp.hdr = rank_ctl_pkt_rsp_hdr[r];
          rsp.payload = rank_ctl_pkt_rsp_payload[r];
          rsp_queue.push_back(rsp);
          rsp_due.push_back(rsp_delay_max == 0 ? cycle : cycle + $urandom_range(rsp_delay_max, rsp_delay_min));
          reads_done[r]++;
        end
      end
      if (rsp_queue.size() > rsp_queue_max) rsp_queue_max = rsp_queue.size();
      // A status with tag 0 is held with ready low, so that the host's requests back up, and then
      // goes to the host in the cycle ready rises.
      status_stall = rsp_queue.size() != 0 && 32'(rsp_queue[0].rank) == status_meet_rank &&
          rsp_queue[0].hdr.rsp_type == RSP_STATUS && rsp_queue[0].payload[EPOCH_W-1:0] == '0 &&
          status_wait < status_meet_cycles;
      req_ready_q <= ready_draw && !status_stall;
      if (status_stall) begin
        status_wait <= status_wait + 1;
        ctl_host_rsp_valid <= 1'b0;
      end else if (rsp_queue.size() != 0 && cycle >= rsp_due[0]) begin
        status_wait <= 0;
        ctl_host_rsp_valid <= 1'b1;
        ctl_host_rsp <= rsp_queue.pop_front();
        void'(rsp_due.pop_front());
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
        if (rank_held[r]) begin
          ctl_rank_win_grant[r] <= 1'b0;
          ctl_rank_win_close[r] <= 1'b0;
          win_state[r] = WIN_GAP;
          win_timer[r] = 0;
        end else
        case (win_state[r])
          WIN_IDLE:
          if (win_timer[r] >= 8 && !hold_closed[r]) begin
            ctl_rank_win_grant[r] <= 1'b1;
            win_state[r] = WIN_OPEN;
            win_timer[r] = 0;
            win_extra[r] = $urandom_range(window_open_jitter, 0);
          end
          WIN_OPEN:
          if ((window_open_cycles != 0 && win_timer[r] >= window_open_cycles + win_extra[r]) || hold_closed[r]) begin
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
            win_extra[r] = $urandom_range(window_open_jitter, 0);
          end
        endcase
      end
    end
  end

endmodule
