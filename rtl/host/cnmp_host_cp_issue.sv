// Request selection of a channel port: the stream order of each rank and the request register.
module cnmp_host_cp_issue
  import cnmp_pkg::*;
  import cnmp_host_cp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // REQUESTERS
    input logic     [RANKS_PER_CHANNEL-1:0]               poll_link_up_q,
    input logic     [RANKS_PER_CHANNEL-1:0]               poll_link_restart,
    input logic     [RANKS_PER_CHANNEL-1:0]               poll_ctl_valid,
    input pkt_hdr_t [RANKS_PER_CHANNEL-1:0]               poll_ctl_hdr,
    input logic     [RANKS_PER_CHANNEL-1:0]               poll_status_valid,
    input logic     [RANKS_PER_CHANNEL-1:0]               slots_abort_valid,
    input logic     [RANKS_PER_CHANNEL-1:0][ RSLOT_W-1:0] slots_abort_slot,
    input logic     [RANKS_PER_CHANNEL-1:0][TENANT_W-1:0] slots_abort_tenant,
    input logic     [RANKS_PER_CHANNEL-1:0]               slots_rd_valid,
    input logic     [RANKS_PER_CHANNEL-1:0][ RSLOT_W-1:0] slots_rd_slot,
    input logic     [RANKS_PER_CHANNEL-1:0][ CHUNK_W-1:0] slots_rd_chunk,
    input logic     [RANKS_PER_CHANNEL-1:0]               read_room,
    input logic                                           read_place,
    input logic     [RANKS_PER_CHANNEL-1:0]               pack_pkt_valid,
    input packet_t  [RANKS_PER_CHANNEL-1:0]               pack_pkt,

    // GRANTS
    output logic [RANKS_PER_CHANNEL-1:0] take_ctl,
    output logic [RANKS_PER_CHANNEL-1:0] take_abort,
    output logic [RANKS_PER_CHANNEL-1:0] take_status,
    output logic [RANKS_PER_CHANNEL-1:0] take_read,
    output logic [RANKS_PER_CHANNEL-1:0] take_pkt,
    output logic                         rank_idx,

    // CHANNEL
    output logic      host_ctl_req_valid,
    input  logic      ctl_host_req_ready,
    output chan_req_t host_ctl_req
);

  localparam int Ranks = RANKS_PER_CHANNEL;

  typedef enum logic [2:0] {
    SRC_NONE   = 3'd0,
    SRC_CTL    = 3'd1,  // reset rank, register access, abort tenant
    SRC_ABORT  = 3'd2,  // abort slot
    SRC_STATUS = 3'd3,
    SRC_READ   = 3'd4,  // chunk read
    SRC_PKT    = 3'd5   // instruction packet
  } source_e;

  source_e [Ranks-1:0] rank_source;
  logic [Ranks-1:0] prefer_read_q;
  logic [Ranks-1:0] rank_req;
  logic [Ranks-1:0] rank_grant;
  logic rank_valid;
  logic req_load;
  chan_req_t req_next;

  // STREAM ORDER
  for (genvar r = 0; r < Ranks; r++) begin : g_rank
    // Link up falls a cycle after the restart is decided, so nothing that needs the link is
    // loaded in that cycle either.
    logic link_open;
    assign link_open = poll_link_up_q[r] && !poll_link_restart[r];

    // Stream order of one rank: control, abort slot, status, then reads and packets in turn.
    always_comb begin
      logic read_ok;
      logic pkt_ok;
      read_ok = link_open && slots_rd_valid[r] && read_room[r] && read_place;
      pkt_ok = link_open && pack_pkt_valid[r];
      rank_source[r] = SRC_NONE;
      if (poll_ctl_valid[r]) begin
        rank_source[r] = SRC_CTL;
      end else if (link_open && slots_abort_valid[r]) begin
        rank_source[r] = SRC_ABORT;
      end else if (poll_status_valid[r] && read_room[r]) begin
        rank_source[r] = SRC_STATUS;
      end else if (read_ok && (!pkt_ok || prefer_read_q[r])) begin
        rank_source[r] = SRC_READ;
      end else if (pkt_ok) begin
        rank_source[r] = SRC_PKT;
      end
    end

    assign rank_req[r] = rank_source[r] != SRC_NONE;
    assign take_ctl[r] = req_load && rank_grant[r] && rank_source[r] == SRC_CTL;
    assign take_abort[r] = req_load && rank_grant[r] && rank_source[r] == SRC_ABORT;
    assign take_status[r] = req_load && rank_grant[r] && rank_source[r] == SRC_STATUS;
    assign take_read[r] = req_load && rank_grant[r] && rank_source[r] == SRC_READ;
    assign take_pkt[r] = req_load && rank_grant[r] && rank_source[r] == SRC_PKT;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        prefer_read_q[r] <= 1'b0;
      end else if (take_read[r]) begin
        prefer_read_q[r] <= 1'b0;
      end else if (take_pkt[r]) begin
        prefer_read_q[r] <= 1'b1;
      end
    end
  end

  // RANK ARBITRATION
  cnmp_arb_rr #(
      .N(Ranks)
  ) u_rank_arb (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_req       (rank_req),
      .in_advance   (req_load),
      .out_grant    (rank_grant),
      .out_grant_idx(rank_idx),
      .out_valid    (rank_valid)
  );

  always_comb begin
    req_next = '0;
    req_next.rank = rank_idx;
    case (rank_source[rank_idx])
      SRC_CTL: begin
        req_next.write = 1'b1;
        req_next.hdr   = poll_ctl_hdr[rank_idx];
      end
      SRC_ABORT: begin
        req_next.write = 1'b1;
        req_next.hdr.pkt_type = PKT_ABORT_SLOT;
        req_next.hdr.tenant = slots_abort_tenant[rank_idx];
        req_next.hdr.rank_slot = slots_abort_slot[rank_idx];
      end
      SRC_STATUS: begin
        req_next.rd_req.kind = RD_STATUS;
      end
      SRC_READ: begin
        req_next.rd_req.kind = RD_CHUNK;
        req_next.rd_req.rank_slot = slots_rd_slot[rank_idx];
        req_next.rd_req.chunk = slots_rd_chunk[rank_idx];
      end
      SRC_PKT: begin
        req_next.write = 1'b1;
        req_next.hdr = pack_pkt[rank_idx].hdr;
        req_next.payload = pack_pkt[rank_idx].payload;
      end
      default: req_next.write = 1'b0;
    endcase
  end

  // REQUEST REGISTER
  assign req_load = !host_ctl_req_valid || ctl_host_req_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_ctl_req_valid <= 1'b0;
    end else if (req_load) begin
      host_ctl_req_valid <= rank_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (req_load && rank_valid) begin
      host_ctl_req <= req_next;
    end
  end

endmodule
