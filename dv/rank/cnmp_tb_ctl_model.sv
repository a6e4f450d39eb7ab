module cnmp_tb_ctl_model
  import cnmp_pkg::*;
  import cnmp_model_pkg::*;
  import cnmp_tb_pkg::*;
  import cnmp_tb_rank_pkg::*;
(
    input logic clk,
    output logic ctl_rank_pkt_wr_valid,
    output pkt_hdr_t ctl_rank_pkt_wr_hdr,
    output logic [PAYLOAD_W-1:0] ctl_rank_pkt_wr_payload,
    output logic ctl_rank_pkt_rd_valid,
    output pkt_rd_req_t ctl_rank_pkt_rd_req,
    input logic rank_ctl_pkt_rsp_valid,
    input rsp_hdr_t rank_ctl_pkt_rsp_hdr,
    input logic [PAYLOAD_W-1:0] rank_ctl_pkt_rsp_payload,
    output logic ctl_rank_win_grant,
    output logic ctl_rank_win_close,
    input logic rank_ctl_win_released
);

  typedef enum int {
    WIN_MANUAL,
    WIN_RANDOM
  } win_mode_e;

  typedef enum int {
    WIN_IDLE,
    WIN_OPEN,
    WIN_CLOSING,
    WIN_CLOSED
  } win_state_e;

  cnmp_tb_read outstanding[$];
  int unsigned read_latency_max;
  int unsigned reads_done;

  // POLLING
  bit poll_enable;
  int unsigned poll_interval = 16;
  int unsigned poll_wait;
  int unsigned polls;
  bit rank_held = 1;  // the rank is in reset, so nothing is sent to it and nothing read from it

  // WINDOW CONTROL
  win_mode_e win_mode = WIN_MANUAL;
  win_state_e win_state = WIN_IDLE;
  int unsigned win_open_min = 200;
  int unsigned win_open_max = 2000;
  int unsigned win_closed_min = 1;
  int unsigned win_closed_max = 200;
  int unsigned win_timer;
  bit win_close_request;  // close at the next edge, set by a test or a monitor
  bit handover_enable;  // the controller uses the DRAM itself between windows
  bit win_hold;  // no grant while set; set at each release under handover_enable
  int unsigned windows_opened;
  int unsigned windows_closed;

  initial begin
    ctl_rank_pkt_wr_valid = 0;
    ctl_rank_pkt_rd_valid = 0;
    ctl_rank_win_grant = 0;
    ctl_rank_win_close = 0;
    ctl_rank_pkt_wr_hdr = '0;
    ctl_rank_pkt_wr_payload = '0;
    ctl_rank_pkt_rd_req = '0;
  end

  function automatic logic [PAYLOAD_W-1:0] noise_line();
    logic [PAYLOAD_W-1:0] line;
    for (int i = 0; i < PAYLOAD_W / 32; i++) line[32*i+:32] = $urandom;
    return line;
  endfunction

  // PORT DRIVER
  // Inputs sampled here are the values of the cycle that ends at this edge.
  always @(posedge clk) begin
    cnmp_tb_read rec;
    cnmp_tb_packet packet;

    // Responses in request order
    if (rank_ctl_pkt_rsp_valid && !rank_held) begin
      if (verbose)
        $display("%0d rsp type %0d slot %0d chunk %0d err %0d cause %0d seq %0d data %h", cycle,
                 rank_ctl_pkt_rsp_hdr.rsp_type, rank_ctl_pkt_rsp_hdr.rank_slot, rank_ctl_pkt_rsp_hdr.chunk,
                 rank_ctl_pkt_rsp_hdr.error, rank_ctl_pkt_rsp_hdr.cause, rank_ctl_pkt_rsp_hdr.term_seq,
                 rank_ctl_pkt_rsp_payload[63:0]);
      if (outstanding.size() == 0) tb_fail("packet response with no read outstanding");
      else begin
        rec = outstanding.pop_front();
        rec.hdr = rank_ctl_pkt_rsp_hdr;
        rec.payload = rank_ctl_pkt_rsp_payload;
        if (cycle - rec.issue_cycle > PKT_RD_LATENCY_MAX && !rec.late_reported)
          tb_fail($sformatf("response %0d cycles after its read, limit %0d", cycle - rec.issue_cycle,
                            PKT_RD_LATENCY_MAX));
        if (cycle - rec.issue_cycle > read_latency_max) read_latency_max = 32'(cycle - rec.issue_cycle);
        rec.done = 1;
        reads_done++;
        on_response(rec);
      end
    end
    if (outstanding.size() != 0 && !outstanding[0].late_reported &&
        cycle - outstanding[0].issue_cycle > PKT_RD_LATENCY_MAX) begin
      outstanding[0].late_reported = 1;
      tb_fail($sformatf("no response within %0d cycles to read kind %0d slot %0d chunk %0d",
                        PKT_RD_LATENCY_MAX, outstanding[0].req.kind, outstanding[0].req.rank_slot,
                        outstanding[0].req.chunk));
    end

    // Packet writes, one per cycle
    if (pkt_queue.size() != 0 && !rank_held) begin
      packet = pkt_queue.pop_front();
      packet.sample_cycle = cycle + 1;
      ctl_rank_pkt_wr_valid <= 1'b1;
      ctl_rank_pkt_wr_hdr <= packet.hdr;
      ctl_rank_pkt_wr_payload <= packet.payload;
      if (verbose)
        $display("%0d pkt type %0d tenant %0d slot %0d first %0d last %0d count %0d abort %0d det %0d weighted %0d reg %04h %08h",
                 cycle, packet.hdr.pkt_type, packet.hdr.tenant, packet.hdr.rank_slot, packet.hdr.first, packet.hdr.last,
                 packet.hdr.count, packet.hdr.abort_bag, packet.hdr.det, packet.hdr.weighted, packet.hdr.reg_addr,
                 packet.hdr.reg_data);
      apply_packet(packet);
      packet.sent = 1;
    end else begin
      ctl_rank_pkt_wr_valid <= 1'b0;
      ctl_rank_pkt_wr_hdr <= pkt_hdr_t'(noise_line());
      ctl_rank_pkt_wr_payload <= noise_line();
    end

    // Read requests, at most eight in flight
    if (read_queue.size() != 0 && outstanding.size() < PKT_RD_OUTSTANDING && !rank_held) begin
      rec = read_queue.pop_front();
      rec.issue_cycle = cycle + 1;
      ctl_rank_pkt_rd_valid <= 1'b1;
      ctl_rank_pkt_rd_req <= rec.req;
      outstanding.push_back(rec);
      if (verbose) $display("%0d read kind %0d slot %0d chunk %0d", cycle, rec.req.kind, rec.req.rank_slot, rec.req.chunk);
    end else begin
      ctl_rank_pkt_rd_valid <= 1'b0;
      ctl_rank_pkt_rd_req <= pkt_rd_req_t'($urandom);
    end

    // Status polls, one in flight
    if (poll_enable && !rank_held) begin
      if (poll_wait != 0) poll_wait--;
      else if (!status_pending()) begin
        issue_status_read();
        polls++;
        poll_wait = poll_interval;
      end
    end

    window_step();
  end

  function automatic bit status_pending();
    foreach (outstanding[i]) if (outstanding[i].kind == READ_STATUS) return 1;
    foreach (read_queue[i]) if (read_queue[i].kind == READ_STATUS) return 1;
    return 0;
  endfunction

  // WINDOW
  // Grant and close are driven only here, from requests that the tasks below set.
  bit win_open_request;
  bit win_drop_request;

  task automatic window_step();
    if (win_drop_request) begin
      win_drop_request = 0;
      win_open_request = 0;
      win_close_request = 0;
      win_hold = 0;
      ctl_rank_win_grant <= 1'b0;
      ctl_rank_win_close <= 1'b0;
      win_mode = WIN_MANUAL;
      win_state = WIN_IDLE;
      return;
    end
    case (win_state)
      WIN_OPEN: begin
        win_open_request = 0;
        if (win_timer != 0) win_timer--;
        if (win_close_request || (win_mode == WIN_RANDOM && win_timer == 0)) begin
          win_close_request = 0;
          ctl_rank_win_close <= 1'b1;
          win_state = WIN_CLOSING;
        end
      end
      WIN_CLOSING:
      if (rank_ctl_win_released) begin
        ctl_rank_win_grant <= 1'b0;
        ctl_rank_win_close <= 1'b0;
        windows_closed++;
        win_hold = handover_enable;
        win_timer = $urandom_range(win_closed_min, win_closed_max);
        win_state = WIN_CLOSED;
      end
      default: begin
        win_close_request = 0;
        if (win_timer != 0) win_timer--;
        if (!win_hold && (win_open_request || (win_state == WIN_CLOSED && win_mode == WIN_RANDOM && win_timer == 0))) begin
          win_open_request = 0;
          ctl_rank_win_grant <= 1'b1;
          ctl_rank_win_close <= 1'b0;
          windows_opened++;
          win_timer = $urandom_range(win_open_min, win_open_max);
          win_state = WIN_OPEN;
        end
      end
    endcase
  endtask

  task automatic window_open();
    while (win_state != WIN_OPEN) begin
      if (win_state != WIN_CLOSING) win_open_request = 1;
      @(posedge clk);
    end
  endtask

  // Closes the window and waits until the controller has taken it back.
  task automatic window_close();
    win_mode = WIN_MANUAL;
    if (win_state == WIN_OPEN) win_close_request = 1;
    @(posedge clk);
    while (win_state == WIN_OPEN || win_state == WIN_CLOSING) @(posedge clk);
  endtask

  task automatic window_random(int unsigned open_min, int unsigned open_max, int unsigned closed_min,
                               int unsigned closed_max);
    win_open_min = open_min;
    win_open_max = open_max;
    win_closed_min = closed_min;
    win_closed_max = closed_max;
    win_mode = WIN_RANDOM;
    window_open();
  endtask

  // Stops random closes and leaves the window open.
  task automatic window_hold_open();
    win_mode = WIN_MANUAL;
    window_open();
  endtask

  // The rank was reset, so its reads are lost and the window is taken back.
  task automatic rank_reset_seen();
    foreach (outstanding[i]) begin
      outstanding[i].done = 1;
      if (outstanding[i].bag != null) outstanding[i].bag.reads_in_flight--;
    end
    outstanding.delete();
    foreach (read_queue[i]) read_queue[i].done = 1;
    read_queue.delete();
    win_drop_request = 1;
    poll_wait = poll_interval;
    rank_held = 1;
  endtask

  // PACKETS
  task automatic send_packet(pkt_hdr_t hdr, line_t payload = '0, bit no_room = 0);
    cnmp_tb_packet packet = new;
    packet.hdr = hdr;
    packet.payload = payload;
    packet.no_room = no_room;
    pkt_queue.push_back(packet);
    while (!packet.sent) @(posedge clk);
  endtask

  // An instruction waits for a credit of its tenant from the status counters.
  task automatic send_instr(cnmp_tb_packet packet, bit ignore_credit = 0);
    int unsigned tenant = packet.hdr.tenant;
    if (!ignore_credit) while (credits_free(tenant) == 0) @(posedge clk);
    queued_count[tenant]++;
    pkt_queue.push_back(packet);
    while (!packet.sent) @(posedge clk);
  endtask

  task automatic wait_writes_done();
    while (pkt_queue.size() != 0) @(posedge clk);
    @(posedge clk);
  endtask

  task automatic reg_write(logic [15:0] addr, logic [31:0] data);
    pkt_hdr_t hdr = control_hdr(PKT_REG_WR);
    hdr.reg_addr = addr;
    hdr.reg_data = data;
    send_packet(hdr);
  endtask

  // Register read through a status read issued eight cycles after the packet.
  task automatic reg_read(logic [15:0] addr, output logic [31:0] data);
    pkt_hdr_t hdr = control_hdr(PKT_REG_RD);
    status_t st;
    logic [7:0] want_seq;
    hdr.reg_addr = addr;
    send_packet(hdr);
    want_seq = model.reg_rd_seq;
    repeat (8) @(posedge clk);
    status_read(st);
    if (st.reg_rd_seq !== want_seq || st.reg_rd_addr !== addr)
      tb_fail($sformatf("register read %04h: status shows seq %0d addr %04h, expected seq %0d", addr,
                        st.reg_rd_seq, st.reg_rd_addr, want_seq));
    data = st.reg_rd_data;
  endtask

  // Reads a register and compares it with the model, within the range aborted rows leave.
  task automatic reg_check(logic [15:0] addr, string what);
    logic [31:0] seen;
    logic [31:0] want;
    logic [31:0] least;
    reg_read(addr, seen);
    want = model.reg_read(addr);
    least = model.reg_read_min(addr);
    if (seen !== want && !(seen <= want && seen >= least))
      tb_fail($sformatf("%s (register %04h): expected %0d (at least %0d), seen %0d", what, addr, want, least, seen));
  endtask

  task automatic abort_slot(int unsigned tenant, int unsigned slot);
    send_packet(control_hdr(PKT_ABORT_SLOT, tenant, slot));
  endtask

  task automatic abort_tenant(int unsigned tenant);
    send_packet(control_hdr(PKT_ABORT_TENANT, tenant));
  endtask

  task automatic reset_rank(logic [7:0] epoch);
    pkt_hdr_t hdr = control_hdr(PKT_RESET_RANK);
    hdr.epoch = epoch;
    send_packet(hdr);
  endtask

  // READS
  task automatic status_read(output status_t st);
    cnmp_tb_read rec = new;
    rec.kind = READ_STATUS;
    rec.req = '0;
    rec.req.kind = RD_STATUS;
    issue_read(rec);
    while (!rec.done) @(posedge clk);
    st = status_t'(rec.payload);
  endtask

  task automatic read_chunk(int unsigned slot, int unsigned chunk, output rsp_hdr_t hdr,
                            output line_t payload);
    cnmp_tb_read rec = new;
    rec.kind = READ_PLAIN;
    rec.req.kind = RD_CHUNK;
    rec.req.rank_slot = RSLOT_W'(slot);
    rec.req.chunk = CHUNK_W'(chunk);
    issue_read(rec);
    while (!rec.done) @(posedge clk);
    hdr = rec.hdr;
    payload = rec.payload;
  endtask

  // Polls until the rank shows the model's settled status, and reports the difference if not.
  task automatic settle(int unsigned max_cycles, string what);
    status_t st;
    string diff = "";
    longint start = cycle;
    do begin
      status_read(st);
      diff = model.check_status(st);
      if (diff == "") return;
      repeat (16) @(posedge clk);
    end while (cycle - start < max_cycles);
    tb_fail($sformatf("%s: status not settled after %0d cycles: %s", what, max_cycles, diff));
  endtask

  // ECC ERRORS
  // Flips bits of one stored beat: one bit corrects, two are uncorrectable, and bit 39 is
  // outside the code. The model then expects that on every read of the burst.
  task automatic inject_ecc(int unsigned table_id, logic [LROW_W-1:0] local_row, int unsigned burst,
                            int unsigned beat, int unsigned bits, bit top_bit = 0);
    int unsigned addr;
    int unsigned corrected;
    bit uncorrectable;
    beat_t mask = '0;
    ensure_row(table_id, local_row);
    addr = model.burst_address(table_id, local_row, burst);
    if (top_bit) mask[BEAT_W-1] = 1'b1;
    while ($countones(mask[BEAT_W-2:0]) < bits) mask[$urandom_range(0, BEAT_W - 2)] = 1'b1;
    store.flip(addr, beat, mask);
    store.flip_summary(addr, corrected, uncorrectable);
    model.set_burst_ecc(addr, corrected, uncorrectable);
  endtask

  // One chosen bit of one stored beat
  task automatic inject_ecc_bit(int unsigned table_id, logic [LROW_W-1:0] local_row, int unsigned burst,
                                int unsigned beat, int unsigned bit_index);
    int unsigned addr;
    int unsigned corrected;
    bit uncorrectable;
    beat_t mask = '0;
    ensure_row(table_id, local_row);
    addr = model.burst_address(table_id, local_row, burst);
    mask[bit_index] = 1'b1;
    store.flip(addr, beat, mask);
    store.flip_summary(addr, corrected, uncorrectable);
    model.set_burst_ecc(addr, corrected, uncorrectable);
  endtask

endmodule
