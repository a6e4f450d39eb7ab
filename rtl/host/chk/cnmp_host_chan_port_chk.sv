// Request, read, place and packet checks of a host channel port.
module cnmp_host_chan_port_chk
  import cnmp_pkg::*;
  import cnmp_host_cp_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [CHANNEL_W-1:0] top_cp_channel,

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
    input logic [       RANKS_PER_CHANNEL-1:0]                    link_up,
    input logic [       RANKS_PER_CHANNEL-1:0]                    link_restart,
    input logic [       RANKS_PER_CHANNEL-1:0]                    drain,
    input logic [       RANKS_PER_CHANNEL-1:0][CP_RD_COUNT_W-1:0] read_inflight_q,
    input logic [              CP_PLACE_W-1:0]                    read_place_q,
    input logic                                                   read_overflow,
    input logic [$clog2(CP_CHUNK_DEPTH+1)-1:0]                    chunk_count,
    input logic                                                   chunk_push_q,
    input logic [       RANKS_PER_CHANNEL-1:0]                    read_lost,
    input logic [       RANKS_PER_CHANNEL-1:0]                    read_take,
    input logic                                                   abort_pend_q,

    // DETERMINISTIC TERMS
    input logic [RANKS_PER_CHANNEL-1:0]                                   term_grant,
    input logic [          RSLOT_W-1:0]                                   mg_cp_term_grant_slot,
    input logic [RANKS_PER_CHANNEL-1:0][RANK_SLOTS-1:0][TERM_COUNT_W-1:0] cp_mg_terms,

    // SLOT FREE REPORTS
    input host_table_t [NUM_TABLES-1:0] regs_tables,
    input logic                         cp_sp_slot_free_valid,
    input logic                         cp_sp_slot_free_rank,
    input logic        [   RSLOT_W-1:0] cp_sp_slot_free_slot
);

  localparam int Ranks = RANKS_PER_CHANNEL;
  localparam int CountWidth = CP_RD_COUNT_W + 1;

  logic req_fire;
  logic [Ranks-1:0][CountWidth-1:0] reads_q;
  logic [Ranks-1:0] read_fire;
  logic [Ranks-1:0] rsp_counted;

  assign req_fire = host_ctl_req_valid && ctl_host_req_ready;

  // REQUEST LOAD
  // The request register holds while not ready, so the link is checked where a request is
  // loaded, one cycle before it is first presented. The port decides a restart a cycle after
  // the status with another tag arrives, so a request loaded in the cycle of its arrival is
  // still accepted, as link start allows.
  logic req_loaded_q;
  logic [Ranks-1:0] link_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_loaded_q <= 1'b0;
      link_open_q  <= '0;
    end else begin
      req_loaded_q <= !host_ctl_req_valid || ctl_host_req_ready;
      link_open_q  <= link_up & ~link_restart;
    end
  end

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

    a_no_read_at_loss :
    assert property (@(posedge clk) disable iff (!rst_n) read_lost[r] |-> !read_take[r])
    else $error("read taken for rank %0d in the cycle its reads are given up", r);

    a_rsp_expected :
    assert property (@(posedge clk) disable iff (!rst_n) rsp_counted[r] |-> reads_q[r] != '0)
    else $error("response of rank %0d without a read in flight", r);

    a_instr_link_up :
    assert property (@(posedge clk) disable iff (!rst_n)
        host_ctl_req_valid && req_loaded_q && host_ctl_req.write && host_ctl_req.rank == 1'(r)
        && host_ctl_req.hdr.pkt_type == PKT_INSTR |-> link_open_q[r])
    else $error("instruction to rank %0d loaded while its link is down", r);

    a_abort_link_up :
    assert property (@(posedge clk) disable iff (!rst_n)
        host_ctl_req_valid && req_loaded_q && host_ctl_req.write && host_ctl_req.rank == 1'(r)
        && (host_ctl_req.hdr.pkt_type == PKT_ABORT_SLOT
        || host_ctl_req.hdr.pkt_type == PKT_ABORT_TENANT) |-> link_open_q[r])
    else $error("abort to rank %0d loaded while its link is down", r);

    a_read_link_up :
    assert property (@(posedge clk) disable iff (!rst_n)
        host_ctl_req_valid && req_loaded_q && !host_ctl_req.write && host_ctl_req.rank == 1'(r)
        && host_ctl_req.rd_req.kind == RD_CHUNK |-> link_open_q[r])
    else $error("chunk read to rank %0d loaded while its link is down", r);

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

  // RANK SLOTS HELD
  // Rebuilt from the channel alone. A first instruction packet makes the rank hold its slot,
  // except an empty deterministic bag, which the rank uses up on arrival. The rank lets the
  // slot go on the read of a default-mode slot's last chunk, and a status shows it free. Only
  // a response to a read issued after the opening packet counts, so the responses still owed
  // when the packet went out are skipped.
  //
  // A flagged chunk never counts as the slot let go, because the rank keeps a slot whose table
  // is not valid there until abort slot, and the channel does not show which tables are valid.
  // Once the bag has returned one, only a status issued after an abort of the slot counts, and
  // that abort must follow the read of every flagged chunk. Abort tenant of the bag's tenant
  // and reset rank count as such an abort, because each frees the slot as abort slot does. An
  // abort of a bag that returned no flagged chunk changes nothing here, because the rank
  // ignores abort slot of a slot it has already freed.
  logic [Ranks-1:0][RANK_SLOTS-1:0] held_q;
  logic [Ranks-1:0][RANK_SLOTS-1:0][CountWidth-1:0] skip_q;
  logic [Ranks-1:0][RANK_SLOTS-1:0][TABLE_W-1:0] held_table_q;
  logic [Ranks-1:0][RANK_SLOTS-1:0][TENANT_W-1:0] held_tenant_q;
  logic [Ranks-1:0][RANK_SLOTS-1:0] flagged_q;  // the bag returned a flagged chunk
  logic [Ranks-1:0][RANK_SLOTS-1:0] aborted_q;  // an abort went out after the opening packet
  logic [Ranks-1:0][RANK_SLOTS-1:0][CountWidth-1:0] abort_skip_q;
  logic [Ranks-1:0][RANK_SLOTS-1:0] abort_due_q;  // a flagged read has no abort after it
  // verilator lint_off UNUSEDSIGNAL
  // Only the free bitmap of a status is checked here.
  status_t rsp_status;
  // verilator lint_on UNUSEDSIGNAL

  assign rsp_status = status_t'(ctl_host_rsp.payload);

  for (genvar r = 0; r < Ranks; r++) begin : g_held
    for (genvar s = 0; s < RANK_SLOTS; s++) begin : g_slot
      logic opens;
      logic aborts;
      logic flags;
      logic [CHUNK_W:0] chunks;
      logic status_free;
      logic last_read;
      logic lets_go;

      assign opens = req_fire && host_ctl_req.write && host_ctl_req.rank == 1'(r)
          && host_ctl_req.hdr.pkt_type == PKT_INSTR && host_ctl_req.hdr.first
          && host_ctl_req.hdr.rank_slot == RSLOT_W'(s)
          && !(host_ctl_req.hdr.det && host_ctl_req.hdr.last && host_ctl_req.hdr.count == '0);
      assign aborts = req_fire && host_ctl_req.write && host_ctl_req.rank == 1'(r)
          && ((host_ctl_req.hdr.pkt_type == PKT_ABORT_SLOT
          && host_ctl_req.hdr.rank_slot == RSLOT_W'(s)
          && host_ctl_req.hdr.tenant == held_tenant_q[r][s])
          || (host_ctl_req.hdr.pkt_type == PKT_ABORT_TENANT
          && host_ctl_req.hdr.tenant == held_tenant_q[r][s])
          || host_ctl_req.hdr.pkt_type == PKT_RESET_RANK);
      assign flags = rsp_counted[r] && held_q[r][s] && skip_q[r][s] == '0
          && ctl_host_rsp.hdr.rsp_type == RSP_CHUNK && ctl_host_rsp.hdr.error
          && ctl_host_rsp.hdr.rank_slot == RSLOT_W'(s);

      assign chunks = regs_tables[held_table_q[r][s]].dim[DIM_W-1:4];
      assign status_free = ctl_host_rsp.hdr.rsp_type == RSP_STATUS && rsp_status.slot_free[s];
      assign last_read = ctl_host_rsp.hdr.rsp_type == RSP_CHUNK && !ctl_host_rsp.hdr.det
          && !ctl_host_rsp.hdr.error && ctl_host_rsp.hdr.rank_slot == RSLOT_W'(s)
          && (CHUNK_W + 1)'(ctl_host_rsp.hdr.chunk) == chunks - 1'b1;
      assign lets_go = rsp_counted[r] && skip_q[r][s] == '0 && (flagged_q[r][s] ?
          status_free && aborted_q[r][s] && abort_skip_q[r][s] == '0 && !abort_due_q[r][s] :
          status_free || last_read);

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          held_q[r][s] <= 1'b0;
          skip_q[r][s] <= '0;
        end else if (opens) begin
          held_q[r][s] <= 1'b1;
          skip_q[r][s] <= reads_q[r] - CountWidth'(rsp_counted[r]);
        end else if (read_lost[r]) begin
          skip_q[r][s] <= '0;
        end else if (rsp_counted[r] && skip_q[r][s] != '0) begin
          skip_q[r][s] <= skip_q[r][s] - 1'b1;
        end else if (lets_go) begin
          held_q[r][s] <= 1'b0;
        end
      end

      // FLAGGED CHUNKS AND ABORTS
      // A flagged read answered while the latest abort still has responses owed was issued
      // before that abort, so the abort follows it.
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          flagged_q[r][s] <= 1'b0;
          aborted_q[r][s] <= 1'b0;
          abort_skip_q[r][s] <= '0;
          abort_due_q[r][s] <= 1'b0;
        end else if (opens) begin
          flagged_q[r][s] <= 1'b0;
          aborted_q[r][s] <= 1'b0;
          abort_skip_q[r][s] <= '0;
          abort_due_q[r][s] <= 1'b0;
        end else begin
          if (flags) begin
            flagged_q[r][s] <= 1'b1;
          end

          if (aborts) begin
            aborted_q[r][s] <= 1'b1;
            abort_skip_q[r][s] <= reads_q[r] - CountWidth'(rsp_counted[r]);
          end else if (read_lost[r]) begin
            abort_skip_q[r][s] <= '0;
          end else if (rsp_counted[r] && abort_skip_q[r][s] != '0) begin
            abort_skip_q[r][s] <= abort_skip_q[r][s] - 1'b1;
          end

          if (aborts) begin
            abort_due_q[r][s] <= 1'b0;
          end else if (flags && abort_skip_q[r][s] == '0) begin
            abort_due_q[r][s] <= 1'b1;
          end
        end
      end

      always_ff @(posedge clk) begin
        if (opens) begin
          held_table_q[r][s]  <= host_ctl_req.hdr.table_id;
          held_tenant_q[r][s] <= host_ctl_req.hdr.tenant;
        end
      end
    end
  end

  a_free_not_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      cp_sp_slot_free_valid |-> !held_q[cp_sp_slot_free_rank][cp_sp_slot_free_slot])
  else
    $error(
        "slot %0d of rank %0d handed back while the rank still holds it",
        cp_sp_slot_free_slot,
        cp_sp_slot_free_rank
    );

  a_flagged_abort_sent :
  assert property (@(posedge clk) disable iff (!rst_n)
      cp_sp_slot_free_valid |-> !abort_due_q[cp_sp_slot_free_rank][cp_sp_slot_free_slot])
  else
    $error(
        "slot %0d of rank %0d handed back with no abort sent after its flagged chunk",
        cp_sp_slot_free_slot,
        cp_sp_slot_free_rank
    );

  // CHUNK PLACES
  a_place_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) !read_overflow)
  else $error("chunk response without a reserved place");

  a_place_range :
  assert property (@(posedge clk) disable iff (!rst_n) read_place_q <= CP_PLACE_W'(CP_CHUNK_DEPTH))
  else $error("chunk place counter past the buffer depth");

  a_place_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      CP_PLACE_W'(chunk_count) + CP_PLACE_W'(chunk_push_q)
      <= CP_PLACE_W'(CP_CHUNK_DEPTH) - read_place_q)
  else $error("buffered chunk without a held place");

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
      cp_mg_chunk_valid |-> cp_mg_chunk.source[DEST_W-1:1] == top_cp_channel)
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
      mg_cp_abort_valid && mg_cp_abort.sources[2*top_cp_channel+:Ranks] != '0 |-> !abort_pend_q)
  else $error("abort arrived while the previous one is still pending");

endmodule
