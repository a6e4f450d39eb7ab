// Request, read, place and packet checks of a host channel port.
module cnmp_host_chan_port_chk
  import cnmp_pkg::*;
  import cnmp_host_cp_pkg::*;
#(
    parameter int CHANNEL = 0
) (
    input logic clk,
    input logic rst_n,

    // CHANNEL
    input logic      host_ctl_req_valid,
    input logic      ctl_host_req_ready,
    input chan_req_t host_ctl_req,
    input logic      ctl_host_rsp_valid,
    // verilator lint_off UNUSEDSIGNAL
    // Only the rank of a response is needed to count reads.
    input chan_rsp_t ctl_host_rsp,
    // verilator lint_on UNUSEDSIGNAL

    // MERGE
    input logic               cp_mg_chunk_valid,
    input logic               mg_cp_chunk_ready,
    input host_chunk_t        cp_mg_chunk,
    input logic               cp_mg_timeout_valid,
    input logic               mg_cp_timeout_ready,
    input host_abort_report_t cp_mg_timeout,
    input logic               mg_cp_abort_valid,
    // verilator lint_off UNUSEDSIGNAL
    // Only the source set of an abort is checked.
    input host_abort_t        mg_cp_abort,
    // verilator lint_on UNUSEDSIGNAL

    // SPLITTER AND PACKERS
    input logic                                queue_pop,
    // verilator lint_off UNUSEDSIGNAL
    // The packet marks and rank of the head entry are checked.
    input host_entry_t                         queue_out_entry,
    // verilator lint_on UNUSEDSIGNAL
    input logic        [RANKS_PER_CHANNEL-1:0] pack_open_q,

    // INTERNAL STATE
    input logic [RANKS_PER_CHANNEL-1:0]                    link_up,
    input logic [RANKS_PER_CHANNEL-1:0]                    drain,
    input logic [RANKS_PER_CHANNEL-1:0][CP_RD_COUNT_W-1:0] read_inflight_q,
    input logic [       CP_PLACE_W-1:0]                    read_place_q,
    input logic                                            read_overflow,
    input logic [RANKS_PER_CHANNEL-1:0]                    read_lost,
    input logic                                            abort_pend_q,

    // DETERMINISTIC TERMS
    input logic [RANKS_PER_CHANNEL-1:0]                                   term_grant,
    input logic [          RSLOT_W-1:0]                                   mg_cp_term_grant_slot,
    input logic [RANKS_PER_CHANNEL-1:0][RANK_SLOTS-1:0][TERM_COUNT_W-1:0] cp_mg_terms
);

  localparam int Ranks = RANKS_PER_CHANNEL;
  localparam int CountWidth = CP_RD_COUNT_W + 1;

  logic req_fire;
  logic [Ranks-1:0][CountWidth-1:0] reads_q;
  logic [Ranks-1:0] read_fire;
  logic [Ranks-1:0] rsp_counted;

  assign req_fire = host_ctl_req_valid && ctl_host_req_ready;

  // TERM GRANTS
  // The count is taken in the same edge as the grant it answers, so the pair is registered.
  logic [Ranks-1:0] grant_empty_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_empty_q <= '0;
    end else begin
      for (int r = 0; r < Ranks; r++) begin
        grant_empty_q[r] <= term_grant[r] && cp_mg_terms[r][mg_cp_term_grant_slot] == '0;
      end
    end
  end

  // READS IN FLIGHT
  // Counted at the channel, independently of the port's own counters.
  always_comb begin
    for (int r = 0; r < Ranks; r++) begin
      read_fire[r]   = req_fire && !host_ctl_req.write && host_ctl_req.rank == 1'(r);
      rsp_counted[r] = ctl_host_rsp_valid && ctl_host_rsp.rank == 1'(r) && !drain[r];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_q <= '0;
    end else begin
      for (int r = 0; r < Ranks; r++) begin
        if (read_lost[r]) begin
          reads_q[r] <= CountWidth'(read_fire[r]);
        end else begin
          reads_q[r] <= reads_q[r] + CountWidth'(read_fire[r]) - CountWidth'(rsp_counted[r]);
        end
      end
    end
  end

  for (genvar r = 0; r < Ranks; r++) begin : g_rank
    a_reads_max :
    assert property (@(posedge clk) disable iff (!rst_n)
        reads_q[r] <= CountWidth'(PKT_RD_OUTSTANDING))
    else $error("more than %0d reads in flight at rank %0d", PKT_RD_OUTSTANDING, r);

    a_port_reads_max :
    assert property (@(posedge clk) disable iff (!rst_n)
        read_inflight_q[r] <= CP_RD_COUNT_W'(PKT_RD_OUTSTANDING))
    else $error("port read counter of rank %0d past the limit", r);

    a_rsp_expected :
    assert property (@(posedge clk) disable iff (!rst_n) rsp_counted[r] |-> reads_q[r] != '0)
    else $error("response of rank %0d without a read in flight", r);

    a_instr_link_up :
    assert property (@(posedge clk) disable iff (!rst_n)
        req_fire && host_ctl_req.write && host_ctl_req.rank == 1'(r)
        && host_ctl_req.hdr.pkt_type == PKT_INSTR |-> link_up[r])
    else $error("instruction to rank %0d before link up", r);

    a_term_grant_available :
    assert property (@(posedge clk) disable iff (!rst_n) !grant_empty_q[r])
    else $error("term grant at rank %0d for a slot with no term available", r);

    a_pkt_first_closed :
    assert property (@(posedge clk) disable iff (!rst_n)
        queue_pop && queue_out_entry.rank == 1'(r) && queue_out_entry.kind == ENTRY_ROW
        && queue_out_entry.pkt_first |-> !pack_open_q[r])
    else $error("entry opens a packet while rank %0d has one open", r);

    a_pkt_continue_open :
    assert property (@(posedge clk) disable iff (!rst_n)
        queue_pop && queue_out_entry.rank == 1'(r) && queue_out_entry.kind == ENTRY_ROW
        && !queue_out_entry.pkt_first |-> pack_open_q[r])
    else $error("entry continues a packet while rank %0d has none open", r);
  end

  // CHUNK PLACES
  a_place_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) !read_overflow)
  else $error("chunk response without a reserved place");

  a_place_range :
  assert property (@(posedge clk) disable iff (!rst_n) read_place_q <= CP_PLACE_W'(CP_CHUNK_DEPTH))
  else $error("chunk place counter past the buffer depth");

  // PACKETS
  a_count_plain :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_ctl_req_valid && host_ctl_req.write && host_ctl_req.hdr.pkt_type == PKT_INSTR
      && !host_ctl_req.hdr.weighted |-> host_ctl_req.hdr.count <= COUNT_W'(PLAIN_ENTRIES))
  else $error("plain packet with more than %0d entries", PLAIN_ENTRIES);

  a_count_weighted :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_ctl_req_valid && host_ctl_req.write && host_ctl_req.hdr.pkt_type == PKT_INSTR
      && host_ctl_req.hdr.weighted |-> host_ctl_req.hdr.count <= COUNT_W'(WEIGHTED_ENTRIES))
  else $error("weighted packet with more than %0d entries", WEIGHTED_ENTRIES);

  a_count_zero_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_ctl_req_valid && host_ctl_req.write && host_ctl_req.hdr.pkt_type == PKT_INSTR
      && host_ctl_req.hdr.count == '0 |-> host_ctl_req.hdr.last)
  else $error("empty instruction packet without last");

  // HANDSHAKES
  a_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_ctl_req_valid && !ctl_host_req_ready |=> host_ctl_req_valid && $stable(
      host_ctl_req
  ))
  else $error("channel request changed while waiting for ready");

  a_chunk_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      cp_mg_chunk_valid && !mg_cp_chunk_ready |=> cp_mg_chunk_valid && $stable(
      cp_mg_chunk
  ))
  else $error("chunk changed while waiting for the merge");

  a_chunk_source :
  assert property (@(posedge clk) disable iff (!rst_n)
      cp_mg_chunk_valid |-> cp_mg_chunk.source[DEST_W-1:1] == 4'(CHANNEL))
  else $error("chunk tagged with another channel");

  a_timeout_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      cp_mg_timeout_valid && !mg_cp_timeout_ready
      |=> cp_mg_timeout_valid && $stable(
      cp_mg_timeout
  ))
  else $error("timeout report changed while waiting for the merge");

  a_abort_single :
  assert property (@(posedge clk) disable iff (!rst_n)
      mg_cp_abort_valid && mg_cp_abort.sources[2*CHANNEL+:Ranks] != '0 |-> !abort_pend_q)
  else $error("abort arrived while the previous one is still pending");

endmodule
