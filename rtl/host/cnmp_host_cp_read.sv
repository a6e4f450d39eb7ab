// Response stage, read accounting and chunk buffer of a channel port.
module cnmp_host_cp_read
  import cnmp_pkg::*;
  import cnmp_host_cp_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [CHANNEL_W-1:0] port_channel,

    // CHANNEL RESPONSES
    input logic                              ctl_host_rsp_valid,
    input chan_rsp_t                         ctl_host_rsp,
    input logic      [RANKS_PER_CHANNEL-1:0] poll_drain,

    // DECODED RESPONSE
    output logic      [RANKS_PER_CHANNEL-1:0] read_rsp_seen,
    output logic      [RANKS_PER_CHANNEL-1:0] read_status_valid,
    output logic      [RANKS_PER_CHANNEL-1:0] read_chunk_valid,
    output chan_rsp_t                         read_rsp_q,
    input  logic      [RANKS_PER_CHANNEL-1:0] slots_rsp_keep,

    // ISSUE
    input  logic                                            issue_valid,
    input  logic                                            issue_rank,
    input  logic                                            issue_chunk,
    output logic [RANKS_PER_CHANNEL-1:0]                    read_room,
    output logic [RANKS_PER_CHANNEL-1:0]                    read_lost,
    output logic                                            read_place,
    output logic [RANKS_PER_CHANNEL-1:0][CP_RD_COUNT_W-1:0] read_inflight_q,
    output logic [       CP_PLACE_W-1:0]                    read_place_q,
    output logic                                            read_overflow,

    // MERGE
    output logic        cp_mg_chunk_valid,
    output host_chunk_t cp_mg_chunk,
    input  logic        mg_cp_chunk_ready
);

  localparam logic [CP_RD_COUNT_W-1:0] ReadsMax = CP_RD_COUNT_W'(PKT_RD_OUTSTANDING);
  localparam logic [CP_PLACE_W-1:0] PlacesMax = CP_PLACE_W'(CP_CHUNK_DEPTH);

  logic rsp_valid_q;
  logic [RANKS_PER_CHANNEL-1:0][CP_RD_COUNT_W-1:0] chunk_inflight_q;
  logic [RANKS_PER_CHANNEL-1:0][CP_RSP_AGE_W-1:0] age_q;
  logic [RANKS_PER_CHANNEL-1:0] rsp_rank;
  logic [RANKS_PER_CHANNEL-1:0] issue_here;
  logic [CP_PLACE_W-1:0] lost_places;
  logic is_status;
  logic push;
  logic push_q;
  logic pop;
  logic release_place;
  logic fifo_in_ready;
  chunk_entry_t fifo_in_data;
  chunk_entry_t push_data_q;
  chunk_entry_t fifo_out_data;
  // verilator lint_off UNUSEDSIGNAL
  // The place counter tracks occupancy, so the FIFO's own count is only for the checker.
  logic [$clog2(CP_CHUNK_DEPTH+1)-1:0] fifo_count;
  // verilator lint_on UNUSEDSIGNAL

  // RESPONSE STAGE
  // Responses of a rank that is draining after reset belong to reads issued before it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid_q <= 1'b0;
    end else begin
      rsp_valid_q <= ctl_host_rsp_valid && !poll_drain[ctl_host_rsp.rank];
    end
  end

  always_ff @(posedge clk) begin
    if (ctl_host_rsp_valid) begin
      read_rsp_q <= ctl_host_rsp;
    end
  end

  assign is_status = read_rsp_q.hdr.rsp_type == RSP_STATUS;

  always_comb begin
    for (int r = 0; r < RANKS_PER_CHANNEL; r++) begin
      read_rsp_seen[r] = ctl_host_rsp_valid && ctl_host_rsp.rank == 1'(r);
      read_status_valid[r] = rsp_valid_q && read_rsp_q.rank == 1'(r) && is_status;
      read_chunk_valid[r] = rsp_valid_q && read_rsp_q.rank == 1'(r) && !is_status;
    end
  end

  // READS IN FLIGHT
  // Responses return in order, so the age of the oldest read restarts with every response.
  // A rank whose oldest read has reached the limit gets no read in that cycle, so the loss
  // is decided from registers alone and stays off the request select.
  always_comb begin
    lost_places = '0;
    for (int r = 0; r < RANKS_PER_CHANNEL; r++) begin
      rsp_rank[r]   = rsp_valid_q && read_rsp_q.rank == 1'(r);
      issue_here[r] = issue_valid && issue_rank == 1'(r);
      read_lost[r]  = age_q[r] == CP_RSP_AGE_W'(CP_RSP_TIMEOUT - 1);
      if (read_lost[r]) begin
        lost_places = lost_places + CP_PLACE_W'(chunk_inflight_q[r]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_inflight_q <= '0;
      chunk_inflight_q <= '0;
      age_q <= '0;
    end else begin
      for (int r = 0; r < RANKS_PER_CHANNEL; r++) begin
        if (read_lost[r]) begin
          read_inflight_q[r]  <= '0;
          chunk_inflight_q[r] <= '0;
        end else begin
          read_inflight_q[r] <= read_inflight_q[r] + CP_RD_COUNT_W'(issue_here[r])
              - CP_RD_COUNT_W'(rsp_rank[r]);
          chunk_inflight_q[r] <= chunk_inflight_q[r]
              + CP_RD_COUNT_W'(issue_here[r] && issue_chunk)
              - CP_RD_COUNT_W'(rsp_rank[r] && !is_status);
        end
        if (read_lost[r] || read_inflight_q[r] == '0 || rsp_rank[r]) begin
          age_q[r] <= '0;
        end else if (age_q[r] != CP_RSP_AGE_W'(CP_RSP_TIMEOUT - 1)) begin
          age_q[r] <= age_q[r] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int r = 0; r < RANKS_PER_CHANNEL; r++) begin
      read_room[r] = read_inflight_q[r] < ReadsMax && !read_lost[r];
    end
  end

  // CHUNK PLACES
  assign push = |(read_chunk_valid & slots_rsp_keep);
  assign pop = cp_mg_chunk_valid && mg_cp_chunk_ready;
  assign release_place = |read_chunk_valid && !push;
  assign read_place = read_place_q != '0;
  assign read_overflow = push_q && !fifo_in_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_place_q <= PlacesMax;
    end else begin
      read_place_q <= read_place_q - CP_PLACE_W'(issue_valid && issue_chunk)
          + CP_PLACE_W'(pop) + CP_PLACE_W'(release_place) + lost_places;
    end
  end

  // CHUNK BUFFER
  // A kept chunk is written into the buffer a cycle after the slot lookup that keeps it, to
  // keep that lookup off the write enables of the buffer macros. Its place is already held,
  // so the buffer still has room.
  assign fifo_in_data = '{
          rank: read_rsp_q.rank,
          hdr: read_rsp_q.hdr[CP_RSP_HDR_USED-1:0],
          payload: read_rsp_q.payload
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_q <= 1'b0;
    end else begin
      push_q <= push;
    end
  end

  always_ff @(posedge clk) begin
    push_data_q <= fifo_in_data;
  end

  cnmp_fifo_ram #(
      .WIDTH($bits(chunk_entry_t)),
      .DEPTH(CP_CHUNK_DEPTH)
  ) u_chunk_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (push_q),
      .in_ready (fifo_in_ready),
      .in_data  (push_data_q),
      .out_valid(cp_mg_chunk_valid),
      .out_ready(mg_cp_chunk_ready),
      .out_data (fifo_out_data),
      .out_count(fifo_count)
  );

  assign cp_mg_chunk = '{
          source: {port_channel, fifo_out_data.rank},
          hdr: rsp_hdr_t'({{(HDR_W - CP_RSP_HDR_USED) {1'b0}}, fifo_out_data.hdr}),
          payload: fifo_out_data.payload
      };

endmodule
