// One channel port joined to two rank engines through a controller model.
module tb_host_chan_port;
  import cnmp_pkg::*;

  localparam int Channel = 5;
  localparam int Ranks = RANKS_PER_CHANNEL;
  localparam int Tenants = 4;  // tenant t owns table t
  localparam int TableRows = 4096;
  localparam int TableShift = 20;
  localparam int MbxDepth = 8;
  localparam int SlotQuota = 32;
  localparam int RowsMax = 48;
  localparam int TimeoutCycles = 1500;
  localparam longint CycleLimit = 100000;
  localparam logic [REG_ADDR_W-1:0] RegRankId = 16'h0000;
  localparam logic [REG_ADDR_W-1:0] RegTenantCfg = 16'h0100;
  localparam logic [REG_ADDR_W-1:0] RegTableCfg = 16'h1000;

  // SCOREBOARD RECORDS
  class tb_part;
    bit active;
    bit det;
    int rank;
    int slot;
    int rows;
    int chunks;
    logic [FP32_W-1:0] expected;
    bit [15:0] seen;
    int seen_count;
    bit pushed_all;
    bit freed;
    bit aborted;
    bit timed_out;
    bit pushed_any;
    bit lost;  // its rank went through a link start
    bit last_read;  // the rank answered the read of its last chunk unflagged
    bit expect_link_report;
    bit link_reported;
    logic [FP32_W-1:0] terms[$];
    int terms_seen;
    int term_chunk;
    int granted;
  endclass

  class tb_bag;
    int id;
    int tenant;
    int table_id;
    bit weighted;
    bit det;
    int merge_slot;
    int gen;
    bit poisoned;  // a row out of bounds, so every chunk is flagged
    tb_part part[Ranks];
    function new();
      for (int r = 0; r < Ranks; r++) begin
        part[r] = new();
      end
    endfunction
  endclass

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic [Ranks-1:0] rank_rst_n = '1;
  always #2 clk = ~clk;

  // Resets fall before the first edge, so every asynchronous reset sees an edge.
  initial begin
    #1;
    rst_n = 1'b0;
    rank_rst_n = '0;
  end

  // DUT PORTS
  host_cfg_t regs_cfg;
  host_tenant_cfg_t [NUM_TENANTS-1:0] regs_tenant_cfg;
  host_table_t [NUM_TABLES-1:0] regs_tables;
  logic regs_cp_rreg_valid;
  logic [DEST_W-1:0] regs_cp_rreg_dest;
  logic regs_cp_rreg_write;
  logic [REG_ADDR_W-1:0] regs_cp_rreg_addr;
  logic [REG_DATA_W-1:0] regs_cp_rreg_wdata;
  logic cp_regs_rreg_done;
  logic [REG_DATA_W-1:0] cp_regs_rreg_rdata;
  logic [Ranks-1:0] cp_regs_link_up;
  logic [NUM_TENANTS-1:0] cp_regs_tenant_idle;
  logic [NUM_TENANTS-1:0] sp_cp_tenant_done;
  logic sp_cp_valid;
  host_entry_t sp_cp_entry;
  logic cp_sp_ready;
  logic cp_sp_credit_valid;
  logic cp_sp_credit_rank;
  logic [TENANT_W-1:0] cp_sp_credit_tenant;
  logic [CREDIT_W-1:0] cp_sp_credit_count;
  logic cp_sp_slot_free_valid;
  logic cp_sp_slot_free_rank;
  logic [RSLOT_W-1:0] cp_sp_slot_free_slot;
  logic [TENANT_W-1:0] cp_sp_slot_free_tenant;
  logic [Ranks-1:0] cp_sp_link_up;
  logic cp_mg_chunk_valid;
  host_chunk_t cp_mg_chunk;
  logic mg_cp_chunk_ready;
  logic cp_mg_timeout_valid;
  host_abort_report_t cp_mg_timeout;
  logic mg_cp_timeout_ready;
  logic mg_cp_abort_valid;
  host_abort_t mg_cp_abort;
  logic cp_mg_abort_ack;
  logic [Ranks-1:0][RANK_SLOTS-1:0][TERM_COUNT_W-1:0] cp_mg_terms;
  logic mg_cp_term_grant_valid;
  logic [DEST_W-1:0] mg_cp_term_grant_dest;
  logic [RSLOT_W-1:0] mg_cp_term_grant_slot;
  logic host_ctl_req_valid;
  logic ctl_host_req_ready;
  chan_req_t host_ctl_req;
  logic ctl_host_rsp_valid;
  chan_rsp_t ctl_host_rsp;

  // RANK PORTS
  logic [Ranks-1:0] ctl_rank_pkt_wr_valid;
  pkt_hdr_t [Ranks-1:0] ctl_rank_pkt_wr_hdr;
  logic [Ranks-1:0][PAYLOAD_W-1:0] ctl_rank_pkt_wr_payload;
  logic [Ranks-1:0] ctl_rank_pkt_rd_valid;
  pkt_rd_req_t [Ranks-1:0] ctl_rank_pkt_rd_req;
  logic [Ranks-1:0] rank_ctl_pkt_rsp_valid;
  rsp_hdr_t [Ranks-1:0] rank_ctl_pkt_rsp_hdr;
  logic [Ranks-1:0][PAYLOAD_W-1:0] rank_ctl_pkt_rsp_payload;
  logic [Ranks-1:0] ctl_rank_win_grant;
  logic [Ranks-1:0] ctl_rank_win_close;
  logic [Ranks-1:0] rank_ctl_win_released;
  logic [Ranks-1:0][NUM_SUBCH-1:0] rank_dram_cmd_valid;
  dram_cmd_t [Ranks-1:0][NUM_SUBCH-1:0] rank_dram_cmd;
  logic [Ranks-1:0][NUM_SUBCH-1:0] dram_rank_rd_valid;
  logic [Ranks-1:0][NUM_SUBCH-1:0][DRAM_DATA_W-1:0] dram_rank_rd_data;
  logic [NUM_TABLES-1:0][4:0] row_bursts_log2;

  // TESTBENCH STATE
  string scenario;
  int unsigned errors;
  longint unsigned cycle;
  int dims[Tenants] = '{16, 64, 128, 256};
  tb_bag bags[$];
  tb_bag live[int];
  tb_bag slot_owner[Ranks][RANK_SLOTS];
  int free_slots[Ranks][$];
  int credits[Tenants][Ranks];
  host_entry_t stream[Ranks][$];
  host_entry_t deferred_end[Ranks];
  tb_bag deferred_bag[Ranks];
  tb_bag stream_bag[Ranks][$];
  bit stream_end[Ranks][$];
  int push_rank;
  bit push_taken;
  bit pushing;
  int unsigned push_percent;
  int unsigned chunk_percent;
  int unsigned timeout_percent;
  bit expect_timeouts;
  bit trace;
  int rows_max;
  status_t last_status[Ranks];
  logic [REG_DATA_W-1:0] rreg_rdata_q;
  int unsigned timeouts;
  tb_bag timeout_queue[$];
  int unsigned acks;
  int unsigned rreg_dones;
  int unsigned chunks_taken;
  int unsigned link_drops[Ranks];
  logic [Ranks-1:0] link_up_q;
  bit push_hold[Ranks];
  int unsigned det_percent;
  int unsigned grant_percent;
  int grant_hold_bag;  // terms of this bag are not granted
  bit grant_like_merge;  // grants from counts two cycles old, one term per bag in flight
  logic [Ranks-1:0][RANK_SLOTS-1:0][TERM_COUNT_W-1:0] terms_d1;
  logic [Ranks-1:0][RANK_SLOTS-1:0][TERM_COUNT_W-1:0] terms_d2;
  int unsigned link_reports;
  bit read_reset_armed;  // reset rank 1 at the next chunk 0 read of a dim-256 slot there
  bit read_reset_hit;
  int unsigned terms_taken;
  tb_bag lost_queue[$];
  int hold_slot;  // rank 0 responses are held from the read of chunk 0 of this slot
  int unsigned fence_meets;
  int unsigned restart_meets;
  int unsigned abort_meets;  // link restarts decided with an abort slot waiting
  int restart_hold;  // 1: hold requests at the next status read, 2: release at its answer
  bit bags_stop;
  int reads_inflight[Ranks];
  int unsigned read_losses;  // the port gave up its reads of a rank
  tb_bag flag_bag;  // deterministic bag at rank 0 watched for its abort slot and free report
  int unsigned flag_reads;  // reads of rank 0, numbered like their responses
  int unsigned flag_rsps;
  int flag_pops;
  int unsigned flag_pop_mark;  // number of the read that popped the last term
  int unsigned flag_abort_mark;  // reads issued ahead of the abort slot
  bit flag_abort_sent;
  bit flag_pop_free;  // a status issued after the last pop showed the slot free
  bit flag_abort_free;  // a status issued after the abort slot showed the slot free

  // DUT
  cnmp_host_chan_port u_dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .top_cp_channel        (CHANNEL_W'(Channel)),
      .regs_cfg              (regs_cfg),
      .regs_tenant_cfg       (regs_tenant_cfg),
      .regs_tables           (regs_tables),
      .regs_cp_rreg_valid    (regs_cp_rreg_valid),
      .regs_cp_rreg_dest     (regs_cp_rreg_dest),
      .regs_cp_rreg_write    (regs_cp_rreg_write),
      .regs_cp_rreg_addr     (regs_cp_rreg_addr),
      .regs_cp_rreg_wdata    (regs_cp_rreg_wdata),
      .cp_regs_rreg_done     (cp_regs_rreg_done),
      .cp_regs_rreg_rdata    (cp_regs_rreg_rdata),
      .cp_regs_link_up       (cp_regs_link_up),
      .cp_regs_tenant_idle   (cp_regs_tenant_idle),
      .sp_cp_tenant_done     (sp_cp_tenant_done),
      .sp_cp_valid           (sp_cp_valid),
      .sp_cp_entry           (sp_cp_entry),
      .cp_sp_ready           (cp_sp_ready),
      .cp_sp_credit_valid    (cp_sp_credit_valid),
      .cp_sp_credit_rank     (cp_sp_credit_rank),
      .cp_sp_credit_tenant   (cp_sp_credit_tenant),
      .cp_sp_credit_count    (cp_sp_credit_count),
      .cp_sp_slot_free_valid (cp_sp_slot_free_valid),
      .cp_sp_slot_free_rank  (cp_sp_slot_free_rank),
      .cp_sp_slot_free_slot  (cp_sp_slot_free_slot),
      .cp_sp_slot_free_tenant(cp_sp_slot_free_tenant),
      .cp_sp_link_up         (cp_sp_link_up),
      .cp_mg_chunk_valid     (cp_mg_chunk_valid),
      .cp_mg_chunk           (cp_mg_chunk),
      .mg_cp_chunk_ready     (mg_cp_chunk_ready),
      .cp_mg_timeout_valid   (cp_mg_timeout_valid),
      .cp_mg_timeout         (cp_mg_timeout),
      .mg_cp_timeout_ready   (mg_cp_timeout_ready),
      .mg_cp_abort_valid     (mg_cp_abort_valid),
      .mg_cp_abort           (mg_cp_abort),
      .cp_mg_abort_ack       (cp_mg_abort_ack),
      .cp_mg_terms           (cp_mg_terms),
      .mg_cp_term_grant_valid(mg_cp_term_grant_valid),
      .mg_cp_term_grant_dest (mg_cp_term_grant_dest),
      .mg_cp_term_grant_slot (mg_cp_term_grant_slot),
      .host_ctl_req_valid    (host_ctl_req_valid),
      .ctl_host_req_ready    (ctl_host_req_ready),
      .host_ctl_req          (host_ctl_req),
      .ctl_host_rsp_valid    (ctl_host_rsp_valid),
      .ctl_host_rsp          (ctl_host_rsp)
  );

  // CONTROLLER
  tb_cp_ctl u_ctl (
      .clk                     (clk),
      .host_ctl_req_valid      (host_ctl_req_valid),
      .ctl_host_req_ready      (ctl_host_req_ready),
      .host_ctl_req            (host_ctl_req),
      .ctl_host_rsp_valid      (ctl_host_rsp_valid),
      .ctl_host_rsp            (ctl_host_rsp),
      .ctl_rank_pkt_wr_valid   (ctl_rank_pkt_wr_valid),
      .ctl_rank_pkt_wr_hdr     (ctl_rank_pkt_wr_hdr),
      .ctl_rank_pkt_wr_payload (ctl_rank_pkt_wr_payload),
      .ctl_rank_pkt_rd_valid   (ctl_rank_pkt_rd_valid),
      .ctl_rank_pkt_rd_req     (ctl_rank_pkt_rd_req),
      .rank_ctl_pkt_rsp_valid  (rank_ctl_pkt_rsp_valid),
      .rank_ctl_pkt_rsp_hdr    (rank_ctl_pkt_rsp_hdr),
      .rank_ctl_pkt_rsp_payload(rank_ctl_pkt_rsp_payload),
      .rank_rst_n              (rank_rst_n),
      .ctl_rank_win_grant      (ctl_rank_win_grant),
      .ctl_rank_win_close      (ctl_rank_win_close),
      .rank_ctl_win_released   (rank_ctl_win_released)
  );

  // RANKS
  for (genvar r = 0; r < Ranks; r++) begin : g_rank
    cnmp_rank_top u_rank (
        .clk                     (clk),
        .rst_n                   (rank_rst_n[r]),
        .ctl_rank_pkt_wr_valid   (ctl_rank_pkt_wr_valid[r]),
        .ctl_rank_pkt_wr_hdr     (ctl_rank_pkt_wr_hdr[r]),
        .ctl_rank_pkt_wr_payload (ctl_rank_pkt_wr_payload[r]),
        .ctl_rank_pkt_rd_valid   (ctl_rank_pkt_rd_valid[r]),
        .ctl_rank_pkt_rd_req     (ctl_rank_pkt_rd_req[r]),
        .rank_ctl_pkt_rsp_valid  (rank_ctl_pkt_rsp_valid[r]),
        .rank_ctl_pkt_rsp_hdr    (rank_ctl_pkt_rsp_hdr[r]),
        .rank_ctl_pkt_rsp_payload(rank_ctl_pkt_rsp_payload[r]),
        .ctl_rank_win_grant      (ctl_rank_win_grant[r]),
        .ctl_rank_win_close      (ctl_rank_win_close[r]),
        .rank_ctl_win_released   (rank_ctl_win_released[r]),
        .rank_dram_cmd_valid     (rank_dram_cmd_valid[r]),
        .rank_dram_cmd           (rank_dram_cmd[r]),
        .dram_rank_rd_valid      (dram_rank_rd_valid[r]),
        .dram_rank_rd_data       (dram_rank_rd_data[r])
    );

    tb_cp_dram #(
        .TABLE_SHIFT(TableShift)
    ) u_dram (
        .clk                (clk),
        .row_bursts_log2    (row_bursts_log2),
        .rank_dram_cmd_valid(rank_dram_cmd_valid[r]),
        .rank_dram_cmd      (rank_dram_cmd[r]),
        .dram_rank_rd_valid (dram_rank_rd_valid[r]),
        .dram_rank_rd_data  (dram_rank_rd_data[r])
    );
  end

  // CHECK HELPERS
  function automatic void fail(string msg);
    errors++;
    $display("ERROR at cycle %0d: %s", cycle, msg);
  endfunction

  function automatic int bag_key(int tenant, int merge_slot, int gen);
    return (tenant << 12) | (merge_slot << 4) | gen;
  endfunction

  function automatic bit present(int r);
    return regs_cfg.channel_mask[Channel] && (r == 0 || regs_cfg.second_rank_mask[Channel]);
  endfunction

  function automatic bit part_finished(tb_part p);
    if (!p.active) return 1;
    if (p.aborted) return p.freed;
    if (p.det) return p.freed && p.terms_seen == p.rows;
    return p.freed && p.seen_count == p.chunks;
  endfunction

  // A link start loses every unfinished part at the rank. The splitter model drops what it
  // has not pushed yet, a part the port has seen must be reported to the merge unless its
  // last chunk has been read, and the merge model aborts the bag's other parts.
  function automatic void link_lost(int r);
    foreach (bags[i]) begin
      tb_part p;
      p = bags[i].part[r];
      if (p.active && !part_finished(p) && !p.lost) begin
        p.lost = 1;
        p.expect_link_report = p.pushed_any && !p.aborted && !p.last_read;
        p.aborted = 1;
        p.pushed_all = 1;
        lost_queue.push_back(bags[i]);
      end
    end
    stream[r].delete();
    stream_bag[r].delete();
    stream_end[r].delete();
    deferred_bag[r] = null;
  endfunction

  function automatic void link_restored(int r);
    foreach (bags[i]) begin
      if (bags[i].part[r].lost) begin
        bags[i].part[r].freed = 1;
      end
    end
    free_slots[r].delete();
    for (int s = 0; s < RANK_SLOTS; s++) begin
      free_slots[r].push_back(s);
      slot_owner[r][s] = null;
    end
    for (int t = 0; t < Tenants; t++) begin
      credits[t][r] = MbxDepth;
    end
  endfunction

  // The rank's own slot table, for the check that a slot handed back is free at the rank.
  function automatic bit rank_holds(int r, int s);
    if (r == 0) return g_rank[0].u_rank.u_slots.state_q[s].active;
    return g_rank[1].u_rank.u_slots.state_q[s].active;
  endfunction

  // READ-OUT RESET TRIGGER
  // A status of rank 1 that shows a default-mode dim-16 slot complete starts the reset, and
  // requests are held until the rank answers again, so the slot's one chunk read is answered
  // empty. An empty response carries no chunk number, so only a one-chunk slot sees it as
  // the response to its last chunk read.
  always @(posedge clk) begin
    if (read_reset_armed && ctl_host_rsp_valid && ctl_host_rsp.rank == 1'b1
        && ctl_host_rsp.hdr.rsp_type == RSP_STATUS) begin
      status_t status;
      status = status_t'(ctl_host_rsp.payload);
      for (int s = 0; s < RANK_SLOTS; s++) begin
        if (status.slot_complete[s] && slot_owner[1][s] != null && !slot_owner[1][s].det
            && dims[slot_owner[1][s].table_id] == CHUNK_FP32) begin
          read_reset_armed = 0;
          read_reset_hit = 1;
          u_ctl.ready_percent = 0;
        end
      end
    end
  end

  // CORNER MONITORS
  always @(posedge clk) begin
    if (hold_slot >= 0 && host_ctl_req_valid && ctl_host_req_ready && !host_ctl_req.write
        && host_ctl_req.rank == 1'b0 && host_ctl_req.rd_req.kind == RD_CHUNK
        && int'(host_ctl_req.rd_req.rank_slot) == hold_slot && host_ctl_req.rd_req.chunk == '0)
        begin
      u_ctl.rsp_hold[0] = 1'b1;
    end
    if (restart_hold == 1 && host_ctl_req_valid && ctl_host_req_ready && !host_ctl_req.write
        && host_ctl_req.rd_req.kind == RD_STATUS) begin
      u_ctl.ready_percent = 0;
      restart_hold = 2;
    end else if (restart_hold == 2 && ctl_host_rsp_valid
        && ctl_host_rsp.hdr.rsp_type == RSP_STATUS) begin
      u_ctl.ready_percent = 100;
      restart_hold = 0;
    end
    for (int r = 0; r < Ranks; r++) begin
      reads_inflight[r] += int'(host_ctl_req_valid && ctl_host_req_ready && !host_ctl_req.write
          && host_ctl_req.rank == 1'(r)) - int'(ctl_host_rsp_valid && ctl_host_rsp.rank == 1'(r));
      if (reads_inflight[r] < 0) begin
        fail($sformatf("response from rank %0d with no read in flight", r));
        reads_inflight[r] = 0;
      end
      if (u_dut.read_lost[r]) begin
        read_losses++;
      end
    end
    // Abort tenant against a chunk of another tenant, and a link restart with a packet or an
    // abort slot waiting
    for (int r = 0; r < Ranks; r++) begin
      if (u_dut.poll_tenant_fence_valid[r] && u_dut.read_chunk_valid[r]
          && u_dut.read_rsp_q.hdr.rsp_type == RSP_CHUNK
          && u_dut.read_rsp_q.hdr.tenant != u_dut.poll_tenant_fence_tenant[r]) begin
        fence_meets++;
      end
      if (u_dut.poll_link_restart[r] && u_dut.pack_pkt_valid[r] && !u_dut.read_place
          && !u_dut.slots_abort_valid[r] && (!host_ctl_req_valid || ctl_host_req_ready)) begin
        restart_meets++;
      end
      if (u_dut.poll_link_restart[r] && u_dut.slots_abort_valid[r] && !u_dut.poll_ctl_valid[r]
          && (!host_ctl_req_valid || ctl_host_req_ready)) begin
        abort_meets++;
      end
      if (trace && u_dut.poll_link_restart[r]) begin
        $display("%0d restart of rank %0d, packet %0d, place %0d, request %0d, ready %0d", cycle,
                 r, u_dut.pack_pkt_valid[r], u_dut.read_place, host_ctl_req_valid,
                 ctl_host_req_ready);
      end
    end
  end

  // FLAGGED DETERMINISTIC SLOT
  // Rank 0 answers in request order, so once the count starts with no read in flight,
  // response n of rank 0 answers its read n.
  always @(posedge clk) begin
    if (flag_bag != null) begin
      tb_part p;
      p = flag_bag.part[0];
      if (host_ctl_req_valid && ctl_host_req_ready && host_ctl_req.rank == 1'b0
          && !host_ctl_req.write) begin
        flag_reads++;
      end
      if (ctl_host_rsp_valid && ctl_host_rsp.rank == 1'b0) begin
        flag_rsps++;
      end
      if (host_ctl_req_valid && ctl_host_req_ready && host_ctl_req.rank == 1'b0) begin
        if (!host_ctl_req.write && host_ctl_req.rd_req.kind == RD_CHUNK
            && int'(host_ctl_req.rd_req.rank_slot) == p.slot
            && int'(host_ctl_req.rd_req.chunk) == p.chunks - 1) begin
          flag_pops++;
          if (flag_pops == p.rows) flag_pop_mark = flag_reads;
        end else if (host_ctl_req.write && host_ctl_req.hdr.pkt_type == PKT_ABORT_SLOT
            && int'(host_ctl_req.hdr.rank_slot) == p.slot
            && int'(host_ctl_req.hdr.tenant) == flag_bag.tenant && !flag_abort_sent) begin
          flag_abort_sent = 1;
          flag_abort_mark = flag_reads;
        end
      end
      if (ctl_host_rsp_valid && ctl_host_rsp.rank == 1'b0) begin
        status_t status;
        status = status_t'(ctl_host_rsp.payload);
        if (flag_pops == p.rows && flag_rsps == flag_pop_mark
            && (ctl_host_rsp.hdr.rsp_type != RSP_CHUNK
            || int'(ctl_host_rsp.hdr.rank_slot) != p.slot)) begin
          fail("response to the last pop of the flagged slot not where it was counted");
        end
        if (ctl_host_rsp.hdr.rsp_type == RSP_STATUS && status.slot_free[p.slot]) begin
          if (flag_pops == p.rows && flag_rsps > flag_pop_mark) flag_pop_free = 1;
          if (flag_abort_sent && flag_rsps > flag_abort_mark) flag_abort_free = 1;
        end
      end
      if (cp_sp_slot_free_valid && cp_sp_slot_free_rank == 1'b0
          && int'(cp_sp_slot_free_slot) == p.slot) begin
        if (!flag_abort_sent) begin
          fail($sformatf("slot %0d freed with no abort slot after its flagged terms", p.slot));
        end else if (!flag_abort_free) begin
          fail($sformatf("slot %0d freed before a status after its abort slot showed it", p.slot));
        end
      end
    end
  end

  function automatic bit all_finished();
    foreach (bags[i]) begin
      for (int r = 0; r < Ranks; r++) begin
        if (!part_finished(bags[i].part[r])) return 0;
      end
    end
    return 1;
  endfunction

  // MONITORS
  always @(posedge clk) begin
    cycle++;
    link_up_q <= cp_sp_link_up;
    for (int r = 0; r < Ranks; r++) begin
      if (link_up_q[r] && !cp_sp_link_up[r]) begin
        link_drops[r]++;
        link_lost(r);
      end
      if (!link_up_q[r] && cp_sp_link_up[r]) begin
        link_restored(r);
      end
      if (cp_sp_link_up[r] != cp_regs_link_up[r]) begin
        fail("link up differs between splitter and registers");
      end
    end

    if (rst_n && host_ctl_req_valid && host_ctl_req.rank == 1'b1 && !present(1)) begin
      fail("request to a rank that is not populated");
    end

    // Splitter handshake
    if (sp_cp_valid && cp_sp_ready) begin
      host_entry_t e;
      tb_bag b;
      if (stream[push_rank].size() == 0 || stream_bag[push_rank].size() == 0) begin
        fail($sformatf(
             "entry taken from empty stream %0d (%0d, %0d)",
             push_rank,
             stream[push_rank].size(),
             stream_bag[push_rank].size()
             ));
        finish_test();
      end
      e = stream[push_rank].pop_front();
      b = stream_bag[push_rank].pop_front();
      if (stream_end[push_rank].pop_front()) begin
        b.part[push_rank].pushed_all = 1;
      end
      if ((e.kind == ENTRY_ROW && e.pkt_first) || e.kind == ENTRY_END) begin
        credits[e.tenant][push_rank]--;
      end
      b.part[push_rank].pushed_any = 1;
      push_taken = 1;
      if (trace) begin
        $display("%0d push r%0d kind %0d t%0d slot %0d pf %0d pl %0d bf %0d bl %0d bag %0d", cycle,
                 push_rank, e.kind, e.tenant, e.rank_slot, e.pkt_first, e.pkt_last, e.bag_first,
                 e.bag_last, b.id);
      end
    end

    // Credits
    if (cp_sp_credit_valid) begin
      if (cp_sp_credit_tenant >= Tenants) begin
        fail($sformatf("credit for unused tenant %0d", cp_sp_credit_tenant));
      end else begin
        credits[cp_sp_credit_tenant][cp_sp_credit_rank] += int'(cp_sp_credit_count);
        if (credits[cp_sp_credit_tenant][cp_sp_credit_rank] > MbxDepth) begin
          fail($sformatf(
               "tenant %0d rank %0d credits %0d past the mailbox depth",
               cp_sp_credit_tenant,
               cp_sp_credit_rank,
               credits[cp_sp_credit_tenant][cp_sp_credit_rank]
               ));
        end
      end
    end

    // Slot free
    if (cp_sp_slot_free_valid) begin
      tb_bag b;
      b = slot_owner[cp_sp_slot_free_rank][cp_sp_slot_free_slot];
      if (b == null) begin
        fail($sformatf(
             "free report for idle slot %0d of rank %0d", cp_sp_slot_free_slot, cp_sp_slot_free_rank
             ));
      end else begin
        if (b.tenant != int'(cp_sp_slot_free_tenant)) begin
          fail("free report with the wrong tenant");
        end
        if (rank_holds(int'(cp_sp_slot_free_rank), int'(cp_sp_slot_free_slot))) begin
          fail($sformatf("slot %0d of rank %0d reported free while the rank holds it for bag %0d",
                         cp_sp_slot_free_slot, cp_sp_slot_free_rank, b.id));
        end
        b.part[cp_sp_slot_free_rank].freed = 1;
        slot_owner[cp_sp_slot_free_rank][cp_sp_slot_free_slot] = null;
        free_slots[cp_sp_slot_free_rank].push_back(int'(cp_sp_slot_free_slot));
      end
    end

    // Chunks
    if (cp_mg_chunk_valid && mg_cp_chunk_ready) begin
      int key;
      int r;
      tb_bag b;
      tb_part p;
      chunks_taken++;
      key = bag_key(cp_mg_chunk.hdr.tenant, cp_mg_chunk.hdr.merge_slot, cp_mg_chunk.hdr.gen);
      r   = int'(cp_mg_chunk.source) - 2 * Channel;
      if (!live.exists(key)) begin
        fail($sformatf("chunk for unknown bag tag %0h", key));
      end else if (r < 0 || r >= Ranks) begin
        fail($sformatf("chunk with source %0d", cp_mg_chunk.source));
      end else begin
        b = live[key];
        p = b.part[r];
        if (!p.active) begin
          fail($sformatf("chunk of bag %0d from rank %0d, which holds no part", b.id, r));
        end else if (b.poisoned) begin
          if (cp_mg_chunk.hdr.rsp_type != RSP_CHUNK || !cp_mg_chunk.hdr.error) begin
            fail($sformatf("bag %0d rank %0d chunk not flagged", b.id, r));
          end
        end else if (cp_mg_chunk.hdr.rsp_type != RSP_CHUNK || cp_mg_chunk.hdr.error) begin
          fail($sformatf(
               "bag %0d rank %0d chunk type %0d error %0d cause %0d",
               b.id,
               r,
               cp_mg_chunk.hdr.rsp_type,
               cp_mg_chunk.hdr.error,
               cp_mg_chunk.hdr.cause
               ));
        end else if (int'(cp_mg_chunk.hdr.rank_slot) != p.slot) begin
          fail($sformatf(
               "bag %0d rank %0d chunk from slot %0d, expected %0d",
               b.id,
               r,
               cp_mg_chunk.hdr.rank_slot,
               p.slot
               ));
        end else if (b.det) begin
          check_term(b, r, p);
        end else if (int'(cp_mg_chunk.hdr.chunk) >= p.chunks || p.seen[cp_mg_chunk.hdr.chunk]) begin
          fail($sformatf(
               "bag %0d rank %0d chunk %0d unexpected or repeated", b.id, r, cp_mg_chunk.hdr.chunk
               ));
        end else begin
          p.seen[cp_mg_chunk.hdr.chunk] = 1;
          p.seen_count++;
          for (int k = 0; k < CHUNK_FP32; k++) begin
            if (cp_mg_chunk.payload[FP32_W*k+:FP32_W] != p.expected) begin
              fail($sformatf(
                   "bag %0d rank %0d chunk %0d element %0d is %h, expected %h",
                   b.id,
                   r,
                   cp_mg_chunk.hdr.chunk,
                   k,
                   cp_mg_chunk.payload[FP32_W*k+:FP32_W],
                   p.expected
                   ));
              break;
            end
          end
        end
      end
    end

    // Timeouts and link reports
    if (cp_mg_timeout_valid && mg_cp_timeout_ready && cp_mg_timeout.cause == CAUSE_LINK) begin
      int key;
      int r;
      link_reports++;
      key = bag_key(cp_mg_timeout.tenant, cp_mg_timeout.merge_slot, cp_mg_timeout.gen);
      r   = int'(cp_mg_timeout.source) - 2 * Channel;
      if (!live.exists(key) || r < 0 || r >= Ranks) begin
        fail("link report for an unknown bag");
      end else if (!live[key].part[r].lost) begin
        fail($sformatf("link report for bag %0d rank %0d, which kept its link", live[key].id, r));
      end else if (live[key].part[r].link_reported) begin
        fail($sformatf("repeated link report for bag %0d rank %0d", live[key].id, r));
      end else begin
        live[key].part[r].link_reported = 1;
      end
    end else if (cp_mg_timeout_valid && mg_cp_timeout_ready) begin
      int key;
      int r;
      timeouts++;
      key = bag_key(cp_mg_timeout.tenant, cp_mg_timeout.merge_slot, cp_mg_timeout.gen);
      r   = int'(cp_mg_timeout.source) - 2 * Channel;
      if (!expect_timeouts) begin
        fail("timeout report without a timeout programmed");
      end else if (!live.exists(key) || r < 0 || r >= Ranks) begin
        fail("timeout report for an unknown bag");
      end else if (cp_mg_timeout.cause != CAUSE_TIMEOUT) begin
        fail("timeout report with another cause");
      end else if (live[key].part[r].timed_out) begin
        fail("repeated timeout report");
      end else begin
        live[key].part[r].timed_out = 1;
        timeout_queue.push_back(live[key]);
      end
    end

    if (cp_mg_abort_ack) begin
      acks++;
    end
    if (ctl_host_rsp_valid && ctl_host_rsp.hdr.rsp_type == RSP_STATUS) begin
      last_status[ctl_host_rsp.rank] = status_t'(ctl_host_rsp.payload);
    end
    if (ctl_host_rsp_valid && ctl_host_rsp.hdr.rsp_type == RSP_CHUNK && !ctl_host_rsp.hdr.det
        && !ctl_host_rsp.hdr.error && slot_owner[ctl_host_rsp.rank][ctl_host_rsp.hdr.rank_slot]
        != null) begin
      tb_part p;
      p = slot_owner[ctl_host_rsp.rank][ctl_host_rsp.hdr.rank_slot].part[ctl_host_rsp.rank];
      if (int'(ctl_host_rsp.hdr.chunk) == p.chunks - 1) begin
        p.last_read = 1;
      end
    end
    if (cp_regs_rreg_done) begin
      rreg_dones++;
      rreg_rdata_q = cp_regs_rreg_rdata;
    end
  end

  // SPLITTER DRIVER
  function automatic bit entry_needs_credit(host_entry_t e);
    return (e.kind == ENTRY_ROW && e.pkt_first) || e.kind == ENTRY_END;
  endfunction

  // Like the splitter, the model withdraws an entry whose rank has lost its link.
  always @(negedge clk) begin
    if (push_taken || !sp_cp_valid || !cp_sp_link_up[push_rank]) begin
      int candidates[$];
      candidates.delete();
      push_taken  = 0;
      sp_cp_valid = 1'b0;
      for (int r = 0; r < Ranks; r++) begin
        if (stream[r].size() > 0 && cp_sp_link_up[r] && !push_hold[r] && (!entry_needs_credit(
                stream[r][0]
            ) || credits[stream[r][0].tenant][r] > 0)) begin
          candidates.push_back(r);
        end
      end
      if (pushing && candidates.size() > 0 && $urandom_range(99) < push_percent) begin
        push_rank   = candidates[$urandom_range(candidates.size()-1)];
        sp_cp_valid = 1'b1;
        sp_cp_entry = stream[push_rank][0];
      end
    end
    mg_cp_chunk_ready   = $urandom_range(99) < chunk_percent;
    mg_cp_timeout_ready = $urandom_range(99) < timeout_percent;

    // A tenant is done when the splitter model holds nothing more of it.
    sp_cp_tenant_done = '1;
    for (int r = 0; r < Ranks; r++) begin
      foreach (stream[r][i]) begin
        sp_cp_tenant_done[stream[r][i].tenant] = 1'b0;
      end
      if (deferred_bag[r] != null) begin
        sp_cp_tenant_done[deferred_end[r].tenant] = 1'b0;
      end
    end
  end

  // TERM GRANTS
  // The merge model grants any available term, so one slot can owe several at once. Like the
  // merge, it can instead decide from counts registered once, send the grant registered, and
  // keep one term of a bag in flight until its last chunk is taken.
  function automatic bit term_in_flight(tb_bag b);
    for (int r = 0; r < Ranks; r++) begin
      if (b.part[r].granted > b.part[r].terms_seen) return 1;
    end
    return 0;
  endfunction

  always @(negedge clk) begin
    int choice_rank[$];
    int choice_slot[$];
    logic [Ranks-1:0][RANK_SLOTS-1:0][TERM_COUNT_W-1:0] terms;
    choice_rank.delete();
    choice_slot.delete();
    mg_cp_term_grant_valid = 1'b0;
    for (int r = 0; r < Ranks; r++) begin
      for (int s = 0; s < RANK_SLOTS; s++) begin
        if (cp_mg_terms[r][s] != '0 && (slot_owner[r][s] == null || !slot_owner[r][s].det)) begin
          fail($sformatf("terms shown for slot %0d of rank %0d, which holds no deterministic bag",
                         s, r));
        end
      end
    end
    terms = grant_like_merge ? terms_d2 : cp_mg_terms;
    terms_d2 = terms_d1;
    terms_d1 = cp_mg_terms;
    for (int r = 0; r < Ranks; r++) begin
      for (int s = 0; s < RANK_SLOTS; s++) begin
        tb_bag b;
        b = slot_owner[r][s];
        if (terms[r][s] != '0 && b != null && b.det && b.id != grant_hold_bag
            && !(grant_like_merge && term_in_flight(b))) begin
          choice_rank.push_back(r);
          choice_slot.push_back(s);
        end
      end
    end
    if (rst_n && choice_rank.size() > 0 && $urandom_range(99) < grant_percent) begin
      int pick;
      tb_part p;
      pick = $urandom_range(choice_rank.size() - 1);
      p = slot_owner[choice_rank[pick]][choice_slot[pick]].part[choice_rank[pick]];
      p.granted++;
      if (p.granted > p.rows) begin
        fail($sformatf("slot %0d of rank %0d shows more terms than rows", choice_slot[pick],
                       choice_rank[pick]));
      end
      mg_cp_term_grant_valid = 1'b1;
      mg_cp_term_grant_dest  = DEST_W'(2 * Channel + choice_rank[pick]);
      mg_cp_term_grant_slot  = RSLOT_W'(choice_slot[pick]);
      if (trace) begin
        $display("%0d grant r%0d slot %0d shown %0d", cycle, choice_rank[pick], choice_slot[pick],
                 cp_mg_terms[choice_rank[pick]][choice_slot[pick]]);
      end
    end
  end

  // A term arrives as its chunks in order, tagged with its number within the part.
  function automatic void check_term(tb_bag b, int r, tb_part p);
    if (!cp_mg_chunk.hdr.term || int'(cp_mg_chunk.hdr.term_seq) != p.terms_seen
        || int'(cp_mg_chunk.hdr.chunk) != p.term_chunk || p.terms_seen >= p.rows) begin
      fail($sformatf(
           "bag %0d rank %0d term %0d chunk %0d, expected term %0d chunk %0d",
           b.id,
           r,
           cp_mg_chunk.hdr.term_seq,
           cp_mg_chunk.hdr.chunk,
           p.terms_seen,
           p.term_chunk
           ));
      return;
    end
    for (int k = 0; k < CHUNK_FP32; k++) begin
      if (cp_mg_chunk.payload[FP32_W*k+:FP32_W] != p.terms[p.terms_seen]) begin
        fail($sformatf(
             "bag %0d rank %0d term %0d element %0d is %h, expected %h",
             b.id,
             r,
             p.terms_seen,
             16 * p.term_chunk + k,
             cp_mg_chunk.payload[FP32_W*k+:FP32_W],
             p.terms[p.terms_seen]
             ));
        break;
      end
    end
    p.term_chunk++;
    if (p.term_chunk == p.chunks) begin
      p.term_chunk = 0;
      p.terms_seen++;
      terms_taken++;
    end
  endfunction

  // BAG GENERATION
  function automatic host_entry_t base_entry(tb_bag b, int r, entry_kind_e kind);
    host_entry_t e;
    e = '0;
    e.kind = kind;
    e.rank = 1'(r);
    e.tenant = TENANT_W'(b.tenant);
    e.rank_slot = RSLOT_W'(b.part[r].slot);
    e.merge_slot = MSLOT_W'(b.merge_slot);
    e.gen = GEN_W'(b.gen);
    e.table_id = TABLE_W'(b.table_id);
    e.weighted = b.weighted;
    e.det = b.det;
    return e;
  endfunction

  function automatic void stream_push(int r, tb_bag b, host_entry_t e, bit last);
    stream[r].push_back(e);
    stream_bag[r].push_back(b);
    stream_end[r].push_back(last);
  endfunction

  function automatic void flush_deferred(int r);
    if (deferred_bag[r] != null) begin
      stream_push(r, deferred_bag[r], deferred_end[r], 1);
      deferred_bag[r] = null;
    end
  endfunction

  // Rows are split into packets of random size, and the bag end at the rank takes one of three
  // forms: marks on the last row, a close marker, or an end-only packet.
  function automatic void build_part(tb_bag b, int r);
    tb_part p;
    int per_packet;
    int index;
    int style;
    bit first_packet;
    real sum;
    real weights[4] = '{1.0, 2.0, 3.0, 0.5};
    p = b.part[r];
    per_packet = b.weighted ? WEIGHTED_ENTRIES : PLAIN_ENTRIES;
    if (p.rows == 0 || $urandom_range(1) == 0) begin
      flush_deferred(r);
    end
    sum = 0.0;
    if (p.rows == 0) begin
      host_entry_t e;
      e = base_entry(b, r, ENTRY_END);
      e.bag_first = 1'b1;
      e.bag_last = 1'b1;
      stream_push(r, b, e, 1);
    end else begin
      style = $urandom_range(2);
      index = 0;
      first_packet = 1;
      while (index < p.rows) begin
        int size;
        bit last_packet;
        bit by_close;
        size = $urandom_range((p.rows - index < per_packet) ? p.rows - index : per_packet, 1);
        last_packet = index + size == p.rows;
        by_close = $urandom_range(1) == 1;
        for (int k = 0; k < size; k++) begin
          host_entry_t e;
          int local_row;
          real weight;
          local_row = $urandom_range(TableRows - 1);
          weight = b.weighted ? weights[$urandom_range(3)] : 1.0;
          sum += weight * real'((local_row % 7) + 1);
          if (b.det) begin
            p.terms.push_back(tb_cp_pkg::fp32_of(weight * real'((local_row % 7) + 1)));
          end
          e = base_entry(b, r, ENTRY_ROW);
          e.local_row = LROW_W'(local_row);
          e.weight = tb_cp_pkg::fp32_of(weight);
          e.pkt_first = k == 0;
          e.bag_first = first_packet;
          if (k == size - 1) begin
            if (last_packet) begin
              e.pkt_last = style != 1;
              e.bag_last = style == 0;
            end else begin
              e.pkt_last = !by_close;
            end
          end
          stream_push(r, b, e, last_packet && k == size - 1 && style == 0);
          if (k == size - 1 && ((last_packet && style == 1) || (!last_packet && by_close))) begin
            host_entry_t c;
            c = base_entry(b, r, ENTRY_CLOSE);
            c.bag_last = last_packet;
            stream_push(r, b, c, last_packet);
          end
          if (k == size - 1 && last_packet && style == 2) begin
            host_entry_t c;
            c = base_entry(b, r, ENTRY_END);
            c.bag_last = 1'b1;
            flush_deferred(r);
            deferred_end[r] = c;
            deferred_bag[r] = b;
          end
          // The end-only packet of the previous bag may pass this bag's open packet.
          if (k == 0 && !e.pkt_last && deferred_bag[r] != null && deferred_bag[r] != b) begin
            flush_deferred(r);
          end
        end
        index += size;
        first_packet = 0;
      end
    end
    p.expected = tb_cp_pkg::fp32_of(sum);
  endfunction

  function automatic int outstanding_parts(int r);
    int n;
    n = 0;
    foreach (bags[i]) begin
      if (bags[i].part[r].active && !part_finished(bags[i].part[r])) n++;
    end
    return n;
  endfunction

  task automatic run_bags(int count, int tenant_only, int inflight_max);
    for (int i = 0; i < count; i++) begin
      tb_bag b;
      bit use_rank[Ranks];
      int choice;
      b = new();
      b.id = bags.size();
      b.tenant = (tenant_only >= 0) ? tenant_only : $urandom_range(Tenants - 1);
      b.table_id = b.tenant;
      b.weighted = $urandom_range(1) == 1;
      b.det = $urandom_range(99) < det_percent;
      b.merge_slot = b.id % MERGE_SLOTS;
      b.gen = (b.id / MERGE_SLOTS) % (1 << GEN_W);
      choice = present(1) ? $urandom_range(2) : 0;
      use_rank[0] = choice != 1;
      use_rank[1] = choice != 0;
      for (int r = 0; r < Ranks; r++) begin
        if (use_rank[r]) begin
          while (free_slots[r].size() == 0 || outstanding_parts(
              r
          ) >= inflight_max || !link_up_q[r]) begin
            flush_deferred(0);
            flush_deferred(1);
            @(negedge clk);
          end
        end
      end
      for (int r = 0; r < Ranks; r++) begin
        if (use_rank[r]) begin
          int pick;
          tb_part p;
          p = b.part[r];
          pick = $urandom_range(free_slots[r].size() - 1);
          p.active = 1;
          p.det = b.det;
          p.rank = r;
          p.slot = free_slots[r][pick];
          free_slots[r].delete(pick);
          p.rows = ($urandom_range(9) == 0) ? 0 : $urandom_range(rows_max, 1);
          p.chunks = dims[b.table_id] / CHUNK_FP32;
          slot_owner[r][p.slot] = b;
          build_part(b, r);
        end
      end
      live[bag_key(b.tenant, b.merge_slot, b.gen)] = b;
      bags.push_back(b);
    end
    for (int r = 0; r < Ranks; r++) begin
      flush_deferred(r);
    end
  endtask

  task automatic wait_finished(string what, longint limit = CycleLimit);
    longint start;
    start = cycle;
    while (!all_finished()) begin
      @(negedge clk);
      if (cycle - start > limit) begin
        fail($sformatf(
             "%s did not finish, %0d and %0d entries left to push",
             what,
             stream[0].size(),
             stream[1].size()
             ));
        foreach (bags[i]) begin
          for (int r = 0; r < Ranks; r++) begin
            if (!part_finished(bags[i].part[r])) begin
              int slot;
              slot = bags[i].part[r].slot;
              $display("  bag %0d rank %0d slot %0d rows %0d chunks %0d/%0d freed %0d aborted %0d",
                       bags[i].id, r, slot, bags[i].part[r].rows, bags[i].part[r].seen_count,
                       bags[i].part[r].chunks, bags[i].part[r].freed, bags[i].part[r].aborted);
              $display(
                  "    port state %0d, last status complete %0d free %0d",
                  (r == 0) ? u_dut.g_rank[0].u_slots.slots_state_q[slot] : u_dut.g_rank[1].u_slots.slots_state_q[slot],
                  last_status[r].slot_complete[slot], last_status[r].slot_free[slot]);
            end
          end
        end
        finish_test();
      end
    end
  endtask

  // MERGE ABORTS
  task automatic abort_bag(tb_bag b);
    int unsigned acks_before;
    logic [NUM_DEST-1:0] sources;
    sources = '0;
    for (int r = 0; r < Ranks; r++) begin
      // A lost part is still an unread source to the merge.
      if (b.part[r].active && !part_finished(b.part[r]) && (!b.part[r].aborted || b.part[r].lost))
          begin
        sources[2*Channel+r] = 1'b1;
        b.part[r].aborted = 1;
      end
    end
    if (sources == '0) return;
    acks_before = acks;
    @(negedge clk);
    mg_cp_abort_valid = 1'b1;
    mg_cp_abort = '{
        tenant: TENANT_W'(b.tenant),
        merge_slot: MSLOT_W'(b.merge_slot),
        gen: GEN_W'(b.gen),
        sources: sources
    };
    @(negedge clk);
    mg_cp_abort_valid = 1'b0;
    for (int i = 0; i < 200 && acks == acks_before; i++) begin
      @(negedge clk);
    end
    if (acks != acks_before + 1) begin
      fail($sformatf("abort of bag %0d acknowledged %0d times", b.id, acks - acks_before));
    end
  endtask

  // Bags lost to a link start are aborted as the merge would
  task automatic abort_lost_bags();
    forever begin
      @(negedge clk);
      if (lost_queue.size() > 0) begin
        abort_bag(lost_queue.pop_front());
      end
    end
  endtask

  // RANK REGISTERS
  task automatic rreg(int r, bit write, logic [REG_ADDR_W-1:0] addr, logic [REG_DATA_W-1:0] wdata,
                      output logic [REG_DATA_W-1:0] rdata);
    int unsigned done_before;
    done_before = rreg_dones;
    @(negedge clk);
    regs_cp_rreg_valid = 1'b1;
    regs_cp_rreg_dest  = DEST_W'(2 * Channel + r);
    regs_cp_rreg_write = write;
    regs_cp_rreg_addr  = addr;
    regs_cp_rreg_wdata = wdata;
    @(negedge clk);
    regs_cp_rreg_valid = 1'b0;
    for (int i = 0; i < 2000 && rreg_dones == done_before; i++) begin
      @(negedge clk);
    end
    if (rreg_dones != done_before + 1) begin
      fail($sformatf("rank register access to %h of rank %0d did not finish", addr, r));
    end
    rdata = rreg_rdata_q;
  endtask

  task automatic configure_rank(int r);
    logic [REG_DATA_W-1:0] rdata;
    for (int t = 0; t < Tenants; t++) begin
      rreg(r, 1, RegTenantCfg + REG_ADDR_W'(4 * t), {
           8'(MbxDepth), 8'(MbxDepth * t), 2'b00, 6'(SlotQuota), 8'd1}, rdata);
    end
    for (int n = 0; n < Tenants; n++) begin
      rreg(r, 1, RegTableCfg + REG_ADDR_W'(16 * n), {
           3'b000, 5'(dims[n] / CHUNK_FP32), 3'b000, 9'(dims[n]), 4'(FMT_FP32), 4'(n), 4'h1},
           rdata);
      rreg(r, 1, RegTableCfg + REG_ADDR_W'(16 * n + 4), REG_DATA_W'(n << TableShift), rdata);
      rreg(r, 1, RegTableCfg + REG_ADDR_W'(16 * n + 8), REG_DATA_W'(TableRows), rdata);
    end
    rreg(r, 1, RegRankId, REG_DATA_W'(2 * Channel + r), rdata);
    rreg(r, 0, RegRankId, '0, rdata);
    if (rdata != REG_DATA_W'(2 * Channel + r)) begin
      fail($sformatf("rank %0d RANK_ID reads %h", r, rdata));
    end
    rreg(r, 0, RegTableCfg + REG_ADDR_W'(16 * 3 + 8), '0, rdata);
    if (rdata != REG_DATA_W'(TableRows)) begin
      fail($sformatf("rank %0d TABLE_ROWS[3] reads %h", r, rdata));
    end
  endtask

  task automatic wait_link(logic [Ranks-1:0] expected);
    for (int i = 0; i < 3000 && cp_sp_link_up != expected; i++) begin
      @(negedge clk);
    end
    if (cp_sp_link_up != expected) begin
      fail($sformatf("link up %b, expected %b", cp_sp_link_up, expected));
      finish_test();
    end
  endtask

  task automatic reset_splitter_state();
    for (int r = 0; r < Ranks; r++) begin
      free_slots[r].delete();
      for (int s = 0; s < RANK_SLOTS; s++) begin
        free_slots[r].push_back(s);
        slot_owner[r][s] = null;
      end
      for (int t = 0; t < Tenants; t++) begin
        credits[t][r] = MbxDepth;
      end
    end
  endtask

  task automatic check_idle_state();
    foreach (bags[i]) begin
      for (int r = 0; r < Ranks; r++) begin
        if (bags[i].part[r].active && bags[i].part[r].expect_link_report
            && !bags[i].part[r].link_reported) begin
          fail($sformatf("bag %0d rank %0d lost to a link start without a report", bags[i].id, r));
        end
      end
    end
    for (int r = 0; r < Ranks; r++) begin
      if (!present(r)) continue;
      if (free_slots[r].size() != RANK_SLOTS) begin
        fail($sformatf("rank %0d has %0d free slots at the end", r, free_slots[r].size()));
      end
      for (int t = 0; t < Tenants; t++) begin
        if (credits[t][r] != MbxDepth) begin
          fail($sformatf("tenant %0d rank %0d ends with %0d credits", t, r, credits[t][r]));
        end
      end
    end
  endtask

  task automatic finish_test();
    $display("%s: %0d bags, %0d chunks, %0d terms, %0d timeouts, %0d link reports, %0d acks, %0d cycles",
             scenario, bags.size(), chunks_taken, terms_taken, timeouts, link_reports, acks, cycle);
    if (errors != 0) begin
      $fatal(1, "TEST FAILED with %0d errors", errors);
    end
    $display("TEST PASSED");
    $finish;
  endtask

  // SCENARIOS
  task automatic start(bit second_rank);
    regs_cfg.enable = 1'b1;
    regs_cfg.channel_mask[Channel] = 1'b1;
    regs_cfg.second_rank_mask[Channel] = second_rank;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    rank_rst_n = '1;
    wait_link({second_rank, 1'b1});
    for (int r = 0; r < Ranks; r++) begin
      if (present(r)) configure_rank(r);
    end
    pushing = 1;
  endtask

  task automatic scenario_traffic(bit second_rank, int count);
    start(second_rank);
    run_bags(count, -1, 24);
    wait_finished("traffic");
    check_idle_state();
  endtask

  // DIRECTED DETERMINISTIC BAGS
  function automatic tb_bag directed_bag(int tenant, int r, int rows);
    tb_bag b;
    tb_part p;
    b = new();
    b.id = bags.size();
    b.tenant = tenant;
    b.table_id = tenant;
    b.det = 1;
    b.merge_slot = b.id % MERGE_SLOTS;
    b.gen = (b.id / MERGE_SLOTS) % (1 << GEN_W);
    p = b.part[r];
    p.active = 1;
    p.det = 1;
    p.rank = r;
    p.slot = free_slots[r].pop_front();
    p.rows = rows;
    p.chunks = dims[tenant] / CHUNK_FP32;
    slot_owner[r][p.slot] = b;
    live[bag_key(b.tenant, b.merge_slot, b.gen)] = b;
    bags.push_back(b);
    return b;
  endfunction

  // Rows go out in full packets, the first of them marked as the bag's first.
  function automatic void push_rows(tb_bag b, int r, bit bag_last, int bad_row = -1);
    tb_part p;
    p = b.part[r];
    for (int k = 0; k < p.rows; k++) begin
      host_entry_t e;
      int local_row;
      local_row = (k == bad_row) ? TableRows : $urandom_range(TableRows - 1);
      p.terms.push_back(tb_cp_pkg::fp32_of(real'((local_row % 7) + 1)));
      e = base_entry(b, r, ENTRY_ROW);
      e.local_row = LROW_W'(local_row);
      e.weight = tb_cp_pkg::fp32_of(1.0);
      e.pkt_first = k % PLAIN_ENTRIES == 0;
      e.pkt_last = k % PLAIN_ENTRIES == PLAIN_ENTRIES - 1 || k == p.rows - 1;
      e.bag_first = k < PLAIN_ENTRIES;
      e.bag_last = bag_last && k == p.rows - 1;
      stream_push(r, b, e, e.bag_last);
    end
  endfunction

  function automatic void push_end_only(tb_bag b, int r);
    host_entry_t e;
    e = base_entry(b, r, ENTRY_END);
    e.bag_last = 1'b1;
    stream_push(r, b, e, 1);
  endfunction

  // A deterministic bag's end-only packet waits at the rank behind a later bag of its tenant
  // whose rows wait for term places, while its own terms have all been read. The slot must
  // stay in use until the end-only packet has been handled.
  task automatic scenario_det_end_wait();
    start(0);
    for (int round = 0; round < 6; round++) begin
      tb_bag early;
      tb_bag blocker;
      longint start_cycle;
      early = directed_bag(1, 0, 1 + round % 3);
      blocker = directed_bag(1, 0, 40);
      grant_hold_bag = blocker.id;
      push_rows(early, 0, 0);
      push_rows(blocker, 0, 1);
      push_end_only(early, 0);
      start_cycle = cycle;
      while (early.part[0].terms_seen != early.part[0].rows || !early.part[0].pushed_all) begin
        @(negedge clk);
        if (cycle - start_cycle > CycleLimit) begin
          fail($sformatf("terms of bag %0d were not read", early.id));
          finish_test();
        end
      end
      repeat (2000) @(negedge clk);
      if (early.part[0].freed) begin
        fail($sformatf("bag %0d freed while its end-only packet waits at the rank", early.id));
      end
      if (!rank_holds(0, early.part[0].slot)) begin
        fail($sformatf("rank let bag %0d go before its end-only packet", early.id));
      end
      grant_hold_bag = -1;
      wait_finished("det_end_wait");
    end
    check_idle_state();
  endtask

  task automatic scenario_timeout();
    start(1);
    regs_cfg.timeout = TimeoutCycles;
    expect_timeouts = 1;
    u_ctl.win_enable[1] = 0;
    // Bags are small, so every packet fits the mailbox and every bag end is sent.
    rows_max = 4;
    fork
      run_bags(12, -1, 16);
      forever begin
        @(negedge clk);
        if (timeout_queue.size() > 0) begin
          abort_bag(timeout_queue.pop_front());
        end
      end
    join_any
    for (int i = 0; i < 20000 && !all_finished(); i++) begin
      @(negedge clk);
    end
    u_ctl.win_enable[1] = 1;
    wait_finished("timeout");
    disable fork;
    foreach (bags[i]) begin
      // A part without rows completes without a read, even with the window closed.
      if (bags[i].part[1].active && bags[i].part[1].rows != 0 && !bags[i].part[1].timed_out) begin
        fail($sformatf("bag %0d rank 1 never timed out", bags[i].id));
      end
      if (bags[i].part[0].active && bags[i].part[0].aborted) begin
        if (bags[i].part[0].seen_count != 0 && bags[i].part[0].seen_count
            != bags[i].part[0].chunks) begin
          $display("bag %0d rank 0 aborted after %0d chunks", bags[i].id,
                   bags[i].part[0].seen_count);
        end
      end
    end
    check_idle_state();
  endtask

  task automatic scenario_abort();
    start(1);
    fork
      run_bags(200, -1, 24);
      forever begin
        repeat ($urandom_range(400, 50)) @(negedge clk);
        begin
          tb_bag candidates[$];
          foreach (bags[i]) begin
            bit pushed;
            bit open;
            pushed = 1;
            open   = 0;
            for (int r = 0; r < Ranks; r++) begin
              if (bags[i].part[r].active) begin
                pushed &= bags[i].part[r].pushed_all;
                open |= !part_finished(bags[i].part[r]);
              end
            end
            if (pushed && open) candidates.push_back(bags[i]);
          end
          if (candidates.size() > 0) begin
            abort_bag(candidates[$urandom_range(candidates.size()-1)]);
          end
        end
      end
    join_any
    wait_finished("abort");
    disable fork;
    check_idle_state();
  endtask

  task automatic scenario_host_reset();
    start(1);
    run_bags(60, -1, 24);
    wait_finished("before reset");
    check_idle_state();
    pushing = 0;
    repeat ($urandom_range(40)) @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    reset_splitter_state();
    wait_link(2'b11);
    pushing = 1;
    run_bags(60, -1, 24);
    wait_finished("after reset");
    check_idle_state();
  endtask

  // A register read makes the port poll, and the status shows the reset epoch of rank 1.
  task automatic relink_rank1();
    logic [REG_DATA_W-1:0] rdata;
    rreg(1, 0, RegRankId, '0, rdata);
    wait_link(2'b11);
    if (link_drops[1] != 1 || link_drops[0] != 0) begin
      fail($sformatf("link drops %0d and %0d after a reset of rank 1", link_drops[0], link_drops[1]
           ));
    end
    configure_rank(1);
  endtask

  task automatic scenario_rank_reset();
    start(1);
    run_bags(40, -1, 24);
    wait_finished("before rank reset");
    pushing = 0;
    rank_rst_n[1] = 1'b0;
    repeat (3) @(negedge clk);
    rank_rst_n[1] = 1'b1;
    repeat (10) @(negedge clk);
    relink_rank1();
    pushing = 1;
    run_bags(40, -1, 24);
    wait_finished("after rank reset");
    check_idle_state();
  endtask

  task automatic scenario_teardown();
    int victim;
    victim = 2;
    start(1);
    run_bags(60, -1, 24);
    wait_finished("before teardown");
    // Bags of the victim wait behind a closed window of rank 1 when the teardown comes.
    u_ctl.win_enable[1] = 0;
    run_bags(6, victim, 24);
    // The teardown can come while the victim's entries are still queued in the splitter model,
    // and abort tenant must wait for them.
    repeat ($urandom_range(60)) @(negedge clk);
    foreach (bags[j]) begin
      if (bags[j].tenant == victim) begin
        for (int r = 0; r < Ranks; r++) begin
          if (bags[j].part[r].active && !part_finished(bags[j].part[r])) begin
            bags[j].part[r].aborted = 1;
          end
        end
      end
    end
    regs_tenant_cfg[victim].teardown = 1'b1;
    // Reads already queued at the rank drain only in a window.
    repeat (200) @(negedge clk);
    u_ctl.win_enable[1] = 1;
    for (int i = 0; i < 5000 && !cp_regs_tenant_idle[victim]; i++) begin
      @(negedge clk);
    end
    if (!cp_regs_tenant_idle[victim]) begin
      fail("torn down tenant never reported idle");
    end
    if (cp_regs_tenant_idle != (NUM_TENANTS'(1) << victim)) begin
      fail($sformatf("tenant idle %b during teardown of tenant %0d", cp_regs_tenant_idle, victim));
    end
    wait_finished("teardown");
    regs_tenant_cfg[victim].teardown = 1'b0;
    repeat (5) @(negedge clk);
    if (cp_regs_tenant_idle != '0) begin
      fail("tenant idle held after the teardown request was removed");
    end
    run_bags(60, -1, 24);
    wait_finished("after teardown");
    check_idle_state();
  endtask

  task automatic scenario_rank_reset_traffic();
    bit generated;
    generated = 0;
    start(1);
    fork
      begin
        run_bags(120, -1, 24);
        generated = 1;
      end
      abort_lost_bags();
    join_none
    repeat ($urandom_range(3000, 1500)) @(negedge clk);
    // The rank loses its tables in the reset, so nothing goes to it until they are written.
    push_hold[1] = 1;
    rank_rst_n[1] = 1'b0;
    repeat (3) @(negedge clk);
    rank_rst_n[1] = 1'b1;
    repeat (10) @(negedge clk);
    relink_rank1();
    push_hold[1] = 0;
    wait (generated);
    wait_finished("rank reset under traffic");
    disable fork;
    check_idle_state();
  endtask

  // Rank 1 is reset after a status has shown a one-chunk slot complete there, and before the
  // port reads it. Polls are far apart, so that the read is answered empty before a status
  // shows the reset, and the bag must still end with a link report.
  task automatic scenario_rank_reset_read();
    bit generated;
    generated = 0;
    start(1);
    fork
      begin
        run_bags(120, -1, 24);
        generated = 1;
      end
      abort_lost_bags();
    join_none
    repeat (500) @(negedge clk);
    read_reset_armed = 1;
    wait (read_reset_hit);
    @(negedge clk);
    push_hold[1] = 1;
    rank_rst_n[1] = 1'b0;
    repeat (3) @(negedge clk);
    rank_rst_n[1] = 1'b1;
    repeat (6) @(negedge clk);
    u_ctl.ready_percent = 100;
    repeat (4) @(negedge clk);
    relink_rank1();
    push_hold[1] = 0;
    wait (generated);
    wait_finished("rank reset during read-out");
    disable fork;
    check_idle_state();
  endtask

  // Tenant 0 is torn down while tenant 3 reads its chunks at both ranks, until abort tenant
  // has met a chunk response of tenant 3 twice. Every bag of tenant 3 must still finish.
  task automatic scenario_teardown_other();
    start(1);
    rows_max = 4;
    for (int round = 0; round < 8 && fence_meets < 2; round++) begin
      int unsigned chunks_before;
      chunks_before = chunks_taken;
      run_bags(8, 3, 24);
      wait (chunks_taken > chunks_before);
      repeat ($urandom_range(20)) @(negedge clk);
      regs_tenant_cfg[0].teardown = 1'b1;
      for (int i = 0; i < 2000 && !cp_regs_tenant_idle[0]; i++) begin
        @(negedge clk);
      end
      if (!cp_regs_tenant_idle[0]) begin
        fail("torn down tenant never reported idle");
      end
      regs_tenant_cfg[0].teardown = 1'b0;
      wait_finished("teardown of another tenant", 3000);
    end
    if (fence_meets == 0) begin
      fail("abort tenant never met a chunk of another tenant");
    end
    check_idle_state();
  endtask

  function automatic bit last_chunk_answered(tb_part p);
    return rank_ctl_pkt_rsp_valid[0] && rank_ctl_pkt_rsp_hdr[0].rsp_type == RSP_CHUNK
        && int'(rank_ctl_pkt_rsp_hdr[0].rank_slot) == p.slot
        && int'(rank_ctl_pkt_rsp_hdr[0].chunk) == p.chunks - 1;
  endfunction

  // A poisoned bag at rank 0 returns flagged chunks. Rank 0's responses are held from the read
  // of chunk 0 until the rank has answered the read of the last chunk, and the merge aborts the
  // bag a few cycles after their release, so that the abort meets each of them in turn. The
  // slot must go back through abort slot and a later status, which the port checker asserts.
  task automatic scenario_abort_flagged();
    start(0);
    for (int offset = 0; offset < 6; offset++) begin
      tb_bag b;
      tb_part p;
      b = directed_bag(1, 0, 3);
      p = b.part[0];
      b.det = 0;
      p.det = 0;
      b.poisoned = 1;
      push_rows(b, 0, 1, 1);
      hold_slot = p.slot;
      wait (u_ctl.rsp_hold[0]);
      do @(negedge clk); while (!last_chunk_answered(p));
      @(negedge clk);
      hold_slot = -1;
      u_ctl.rsp_hold[0] = 1'b0;
      repeat (offset) @(negedge clk);
      abort_bag(b);
      wait_finished("flagged bag aborted", 3000);
    end
    check_idle_state();
  endtask

  // A poisoned bag at rank 0 is aborted by the merge while its flagged responses are held, so
  // the port fences a slot that has returned no flagged chunk yet and owes it a drain read. A
  // register read of rank 1 then waits in the request register until those responses are in,
  // and the poll interval drops to 1, so that the next request to rank 0 is a status issued
  // after every read of the bag. It shows the slot freed by the read of the last chunk, and the
  // port must still send abort slot before it reports the slot free.
  task automatic scenario_abort_flagged_poll();
    tb_bag  b;
    tb_part p;
    start(1);
    b = directed_bag(1, 0, 3);
    p = b.part[0];
    b.det = 0;
    p.det = 0;
    b.poisoned = 1;
    push_rows(b, 0, 1, 1);
    hold_slot = p.slot;
    wait (u_ctl.rsp_hold[0]);
    do @(negedge clk); while (!last_chunk_answered(p));
    regs_cfg.poll_interval = 16'hffff;
    repeat (4) @(negedge clk);

    // Register read of rank 1 held in the request register
    u_ctl.ready_percent = 0;
    fork
      begin
        logic [REG_DATA_W-1:0] rdata;
        rreg(1, 0, RegRankId, '0, rdata);
      end
    join_none
    for (int i = 0; i < 200 && !(host_ctl_req_valid && host_ctl_req.rank == 1'b1); i++) begin
      @(negedge clk);
    end
    if (!(host_ctl_req_valid && host_ctl_req.rank == 1'b1)) begin
      fail("no request for rank 1 waits in the request register");
      finish_test();
    end

    // Abort, then the flagged responses, then the status
    abort_bag(b);
    hold_slot = -1;
    u_ctl.rsp_hold[0] = 1'b0;
    regs_cfg.poll_interval = 16'd1;
    for (int i = 0; i < 200 && u_ctl.rsp_queue[0].size() != 0; i++) begin
      @(negedge clk);
    end
    repeat (4) @(negedge clk);
    u_ctl.ready_percent = 100;
    wait_finished("flagged bag aborted ahead of its responses", 3000);
    wait fork;
    regs_cfg.poll_interval = 16'd16;
    check_idle_state();
  endtask

  // A deterministic bag at rank 0 whose first row is out of bounds, so that every term is
  // flagged. Every term is granted and popped, and the merge holds its abort back until a
  // status issued after the last pop has shown the slot free, which the rank does once the
  // last term is popped. The port must still send abort slot on its own and report the slot
  // free only after a status issued after that abort slot.
  task automatic scenario_det_flagged_pop();
    tb_bag b;
    tb_part p;
    longint start_cycle;
    start(0);

    // Requests held until every read of rank 0 is answered, so that the count starts from none
    u_ctl.ready_percent = 0;
    repeat (2 * PKT_RD_LATENCY_MAX) @(negedge clk);
    b = directed_bag(1, 0, 3);
    p = b.part[0];
    b.poisoned = 1;
    flag_bag = b;
    u_ctl.ready_percent = 100;
    push_rows(b, 0, 1, 0);

    start_cycle = cycle;
    while (!flag_pop_free) begin
      @(negedge clk);
      if (cycle - start_cycle > 3000) begin
        fail($sformatf("no status after the last pop of slot %0d showed it free (%0d pops)",
                       p.slot, flag_pops));
        finish_test();
      end
    end
    if (p.granted != p.rows) begin
      fail($sformatf("%0d of %0d terms granted", p.granted, p.rows));
    end

    // Merge abort held back until the port has acted on that status
    for (int i = 0; i < 200 && !flag_abort_sent && !p.freed; i++) begin
      @(negedge clk);
    end
    if (!flag_abort_sent) begin
      fail($sformatf("no abort slot for slot %0d after the status that showed it free", p.slot));
    end
    abort_bag(b);
    wait_finished("flagged deterministic bag popped", 3000);
    check_idle_state();
  endtask

  // The one rank is reset with no read in flight. Requests are held again from its first
  // status read after the reset until the answer with tag 0, so that instructions wait in the
  // port when the restart is decided and the request register is free to load. The merge
  // takes no chunk meanwhile, so the chunk places run out and no chunk read competes. The
  // port checker asserts that no instruction is loaded once the restart is decided.
  // Ready is dropped and rank 0's reads are left to drain before its reset. A read taken in
  // the cycle ready falls is counted one cycle later, so the wait starts a cycle after it.
  task automatic quiet_rank0(int limit);
    u_ctl.ready_percent = 0;
    @(negedge clk);
    for (int i = 0; i < limit && reads_inflight[0] != 0; i++) begin
      @(negedge clk);
    end
    if (reads_inflight[0] != 0) begin
      fail($sformatf("rank reset with %0d reads in flight", reads_inflight[0]));
    end
  endtask

  task automatic scenario_rank_reset_load();
    bit stopped;
    stopped = 0;
    rows_max = 8;
    start(0);
    fork
      begin
        while (!bags_stop) run_bags(1, -1, 24);
        stopped = 1;
      end
      abort_lost_bags();
    join_none
    for (int round = 0; round < 6 && restart_meets < 2; round++) begin
      repeat ($urandom_range(300, 100)) @(negedge clk);
      chunk_percent = 0;
      repeat (100) @(negedge clk);
      quiet_rank0(1000);
      if (trace) begin
        $display("%0d reset round %0d, %0d reads in flight", cycle, round, reads_inflight[0]);
      end
      @(negedge clk);
      rank_rst_n[0] = 1'b0;
      repeat ($urandom_range(10, 1)) @(negedge clk);
      rank_rst_n[0] = 1'b1;
      repeat (5) @(negedge clk);
      restart_hold = 1;
      u_ctl.ready_percent = 100;
      for (int i = 0; i < 3000 && cp_sp_link_up[0]; i++) begin
        @(negedge clk);
      end
      if (cp_sp_link_up[0]) begin
        fail("no link restart after the rank reset");
        finish_test();
      end
      // The rank lost its tables, so nothing goes to it until they are written.
      chunk_percent = 100;
      push_hold[0] = 1;
      wait_link(2'b01);
      configure_rank(0);
      push_hold[0] = 0;
      if (trace) begin
        $display("%0d link up again, %0d restarts met instructions", cycle, restart_meets);
      end
    end
    if (restart_meets == 0) begin
      fail("no link restart met an instruction waiting for the rank");
    end
    // Every read is answered, so each restart comes from a status with tag 0.
    if (read_losses != 0) begin
      fail($sformatf("reads given up %0d times", read_losses));
    end
    bags_stop = 1;
    for (int i = 0; i < 3000 && !stopped; i++) begin
      @(negedge clk);
    end
    wait_finished("rank reset with instructions waiting");
    disable fork;
    check_idle_state();
  endtask

  function automatic bit reg_write_held();
    return host_ctl_req_valid && host_ctl_req.write && host_ctl_req.hdr.pkt_type == PKT_REG_WR;
  endfunction

  // A default-mode bag at rank 0 is aborted by the merge after the rank has been reset, while
  // the answer to the first status read after the reset is held and a register write waits in
  // the request register. Its abort slot therefore waits in the port when the status with tag
  // 0 arrives. The window stays closed, so the slot is never shown complete. The port checker
  // asserts that the abort slot is not loaded once the restart is decided.
  task automatic scenario_abort_restart();
    tb_bag b;
    start(0);
    u_ctl.win_enable[0] = 0;
    for (int i = 0; i < 200 && ctl_rank_win_grant[0]; i++) begin
      @(negedge clk);
    end
    if (ctl_rank_win_grant[0]) begin
      fail("window of rank 0 not closed");
      finish_test();
    end
    b = directed_bag(1, 0, 3);
    b.det = 0;
    b.part[0].det = 0;
    push_rows(b, 0, 1);
    for (int i = 0; i < 200 && !b.part[0].pushed_all; i++) begin
      @(negedge clk);
    end
    if (!b.part[0].pushed_all) begin
      fail($sformatf("entries of bag %0d not taken", b.id));
      finish_test();
    end
    repeat (50) @(negedge clk);

    // Rank reset with no read in flight
    quiet_rank0(200);
    rank_rst_n[0] = 1'b0;
    repeat (3) @(negedge clk);
    rank_rst_n[0] = 1'b1;
    repeat (5) @(negedge clk);

    // First status read after the reset, its answer held
    u_ctl.rsp_hold[0] = 1'b1;
    restart_hold = 1;
    u_ctl.ready_percent = 100;
    for (int i = 0; i < 200 && restart_hold == 1; i++) begin
      @(negedge clk);
    end
    if (restart_hold != 2) begin
      fail("no status read after the rank reset");
      finish_test();
    end

    // Register write in the request register, then the abort
    fork
      begin
        logic [REG_DATA_W-1:0] rdata;
        rreg(0, 1, RegRankId, REG_DATA_W'(2 * Channel), rdata);
      end
    join_none
    for (int i = 0; i < 50 && !reg_write_held(); i++) begin
      @(negedge clk);
    end
    if (!reg_write_held()) begin
      fail("register write not held in the request register");
      finish_test();
    end
    abort_bag(b);
    if (!u_dut.slots_abort_valid[0]) begin
      fail($sformatf("no abort slot waits for slot %0d", b.part[0].slot));
    end

    // Status with tag 0, then link start
    u_ctl.rsp_hold[0] = 1'b0;
    for (int i = 0; i < 500 && cp_sp_link_up[0]; i++) begin
      @(negedge clk);
    end
    if (cp_sp_link_up[0]) begin
      fail("no link restart after the rank reset");
      finish_test();
    end
    wait_link(2'b01);
    wait fork;
    if (abort_meets == 0) begin
      fail("no link restart met an abort slot waiting");
    end
    if (read_losses != 0) begin
      fail($sformatf("reads given up %0d times", read_losses));
    end
    wait_finished("abort slot waiting at a link restart", 3000);
    check_idle_state();
  endtask

  task automatic scenario_host_reset_traffic();
    start(1);
    fork
      run_bags(80, -1, 24);
    join_none
    repeat ($urandom_range(3000, 1500)) @(negedge clk);
    disable fork;
    // The merge is reset with the port, so every bag in flight is forgotten.
    pushing = 0;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    foreach (bags[i]) begin
      for (int r = 0; r < Ranks; r++) begin
        bags[i].part[r].active = 0;
      end
    end
    live.delete();
    lost_queue.delete();
    for (int r = 0; r < Ranks; r++) begin
      stream[r].delete();
      stream_bag[r].delete();
      stream_end[r].delete();
      deferred_bag[r] = null;
    end
    reset_splitter_state();
    rst_n = 1'b1;
    wait_link(2'b11);
    pushing = 1;
    run_bags(60, -1, 24);
    wait_finished("after host reset under traffic");
    check_idle_state();
  endtask

  // MAIN
  initial begin
    errors = 0;
    cycle = 0;
    pushing = 0;
    push_taken = 0;
    push_rank = 0;
    push_percent = 100;
    chunk_percent = 100;
    timeout_percent = 100;
    expect_timeouts = 0;
    rows_max = RowsMax;
    det_percent = 0;
    grant_percent = 50;
    grant_hold_bag = -1;
    grant_like_merge = 0;
    terms_d1 = '0;
    terms_d2 = '0;
    link_reports = 0;
    read_reset_armed = 0;
    read_reset_hit = 0;
    terms_taken = 0;
    hold_slot = -1;
    fence_meets = 0;
    restart_meets = 0;
    abort_meets = 0;
    restart_hold = 0;
    bags_stop = 0;
    flag_bag = null;
    flag_reads = 0;
    flag_rsps = 0;
    flag_pops = 0;
    flag_pop_mark = 0;
    flag_abort_mark = 0;
    flag_abort_sent = 0;
    flag_pop_free = 0;
    flag_abort_free = 0;
    mg_cp_term_grant_valid = 1'b0;
    mg_cp_term_grant_dest = '0;
    mg_cp_term_grant_slot = '0;
    sp_cp_tenant_done = '1;
    for (int r = 0; r < Ranks; r++) begin
      push_hold[r] = 0;
      reads_inflight[r] = 0;
    end
    read_losses = 0;
    timeouts = 0;
    acks = 0;
    rreg_dones = 0;
    chunks_taken = 0;
    link_up_q = '0;
    sp_cp_valid = 1'b0;
    sp_cp_entry = '0;
    mg_cp_abort_valid = 1'b0;
    mg_cp_abort = '0;
    regs_cp_rreg_valid = 1'b0;
    regs_cp_rreg_dest = '0;
    regs_cp_rreg_write = 1'b0;
    regs_cp_rreg_addr = '0;
    regs_cp_rreg_wdata = '0;
    regs_tenant_cfg = '0;
    regs_tables = '0;
    regs_cfg = '0;
    regs_cfg.poll_interval = 16'd16;
    for (int r = 0; r < Ranks; r++) begin
      link_drops[r] = 0;
    end
    for (int n = 0; n < NUM_TABLES; n++) begin
      row_bursts_log2[n] = '0;
    end
    for (int n = 0; n < Tenants; n++) begin
      regs_tables[n].valid = 1'b1;
      regs_tables[n].owner = TENANT_W'(n);
      regs_tables[n].fmt   = FMT_FP32;
      regs_tables[n].dim   = DIM_W'(dims[n]);
      row_bursts_log2[n]   = 5'($clog2(dims[n] / CHUNK_FP32));
    end
    reset_splitter_state();
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "basic";
    trace = $test$plusargs("trace");

    case (scenario)
      "basic": scenario_traffic(1, 150);
      "backpressure": begin
        u_ctl.ready_percent = 40;
        chunk_percent = 25;
        push_percent = 60;
        regs_cfg.poll_interval = 16'd5;
        scenario_traffic(1, 150);
      end
      "one_rank": begin
        scenario_traffic(0, 80);
        if (u_ctl.requests[1] != 0) fail("requests reached the absent rank");
        begin
          logic [REG_DATA_W-1:0] rdata;
          rreg(1, 0, RegRankId, '0, rdata);
        end
      end
      "timeout": scenario_timeout();
      "abort": scenario_abort();
      "host_reset": scenario_host_reset();
      "rank_reset": scenario_rank_reset();
      "teardown": scenario_teardown();
      "det": begin
        det_percent = 60;
        scenario_traffic(1, 120);
      end
      "det_backpressure": begin
        det_percent = 100;
        grant_percent = 15;
        u_ctl.ready_percent = 50;
        chunk_percent = 30;
        scenario_traffic(1, 80);
      end
      "det_merge": begin
        det_percent = 100;
        grant_percent = 100;
        grant_like_merge = 1;
        scenario_traffic(1, 120);
      end
      "det_merge_backpressure": begin
        det_percent = 100;
        grant_percent = 60;
        grant_like_merge = 1;
        u_ctl.ready_percent = 50;
        chunk_percent = 40;
        regs_cfg.poll_interval = 16'd5;
        scenario_traffic(1, 80);
      end
      "det_end_wait": scenario_det_end_wait();
      "rank_reset_traffic": scenario_rank_reset_traffic();
      "rank_reset_read": begin
        regs_cfg.poll_interval = 16'd100;
        scenario_rank_reset_read();
      end
      "host_reset_traffic": scenario_host_reset_traffic();
      "teardown_other": scenario_teardown_other();
      "abort_flagged": scenario_abort_flagged();
      "abort_flagged_poll": scenario_abort_flagged_poll();
      "det_flagged_pop": scenario_det_flagged_pop();
      "rank_reset_load": scenario_rank_reset_load();
      "abort_restart": scenario_abort_restart();
      default: fail($sformatf("unknown scenario %s", scenario));
    endcase
    finish_test();
  end

  initial begin
    #(4 * CycleLimit * 4);
    fail("cycle limit");
    finish_test();
  end

endmodule
