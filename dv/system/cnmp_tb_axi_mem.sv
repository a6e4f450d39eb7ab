module cnmp_tb_axi_mem
  import cnmp_pkg::*;
  import cnmp_model_pkg::*;
  import cnmp_tb_pkg::*;
#(
    parameter int LATENCY_MIN = 4,  // AR to first R beat, in cycles
    parameter int LATENCY_MAX = 40
) (
    input logic clk,
    input logic rst_n,

    input logic [AXI_ID_W-1:0] m_axi_awid,
    input logic [AXI_ADDR_W-1:0] m_axi_awaddr,
    input logic [7:0] m_axi_awlen,
    input logic [2:0] m_axi_awsize,
    input logic [1:0] m_axi_awburst,
    input logic m_axi_awvalid,
    output logic m_axi_awready,
    input logic [AXI_DATA_W-1:0] m_axi_wdata,
    input logic [AXI_DATA_W/8-1:0] m_axi_wstrb,
    input logic m_axi_wlast,
    input logic m_axi_wvalid,
    output logic m_axi_wready,
    output logic [AXI_ID_W-1:0] m_axi_bid,
    output logic [1:0] m_axi_bresp,
    output logic m_axi_bvalid,
    input logic m_axi_bready,
    input logic [AXI_ID_W-1:0] m_axi_arid,
    input logic [AXI_ADDR_W-1:0] m_axi_araddr,
    input logic [7:0] m_axi_arlen,
    input logic [2:0] m_axi_arsize,
    input logic [1:0] m_axi_arburst,
    input logic m_axi_arvalid,
    output logic m_axi_arready,
    output logic [AXI_ID_W-1:0] m_axi_rid,
    output logic [AXI_DATA_W-1:0] m_axi_rdata,
    output logic [1:0] m_axi_rresp,
    output logic m_axi_rlast,
    output logic m_axi_rvalid,
    input logic m_axi_rready
);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;
  localparam int IDS = 1 << AXI_ID_W;

  typedef struct {
    longint unsigned addr;
    int unsigned len;
    int unsigned beat;
    longint unsigned due;
  } read_burst_t;

  typedef struct {
    logic [AXI_ID_W-1:0] id;
    longint unsigned addr;
    int unsigned len;
    int unsigned beat;
    logic [1:0] resp;
  } write_burst_t;

  typedef struct {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_DATA_W/8-1:0] strb;
    bit last;
  } write_beat_t;

  typedef struct {
    logic [AXI_ID_W-1:0] id;
    logic [1:0] resp;
    longint unsigned due;
  } write_resp_t;

  // SETTINGS
  cnmp_axi_image image;
  int unsigned ar_ready_percent = 70;
  int unsigned aw_ready_percent = 70;
  int unsigned w_ready_percent = 70;
  int unsigned r_valid_percent = 75;
  int unsigned b_valid_percent = 60;
  bit interleave = 0;  // R beats of different IDs may interleave
  bit hold_reads = 0;  // read bursts that touch [hold_lo, hold_hi) wait while set
  longint unsigned hold_lo;
  longint unsigned hold_hi;
  bit error_lines[longint unsigned];  // 64-byte lines answered with SLVERR on read and write
  logic [1:0] read_error_lines[longint unsigned];  // response code by line, reads only
  logic [1:0] write_error_lines[longint unsigned];  // response code by line, writes only

  // STATE
  read_burst_t reads[IDS][$];
  int unsigned reads_outstanding;
  int r_lock_id;  // ID whose burst is mid-way, -1 for none
  write_burst_t aw_queue[$];
  write_beat_t w_queue[$];
  write_resp_t b_queue[$];

  // COUNTS
  int unsigned read_bursts;
  int unsigned read_beats;
  int unsigned write_bursts;
  int unsigned write_beats;
  int unsigned read_errors;
  int unsigned write_errors;
  longint unsigned read_error_addrs[$];  // lines answered with an error, in order
  longint unsigned write_error_addrs[$];  // first line of every burst answered with an error
  int unsigned reads_max;

  function automatic void inject_error(longint unsigned addr);
    error_lines[addr&~64'h3F] = 1;
  endfunction

  function automatic void inject_read_error(longint unsigned addr, logic [1:0] resp = RESP_SLVERR);
    read_error_lines[addr&~64'h3F] = resp;
  endfunction

  function automatic void inject_write_error(longint unsigned addr, logic [1:0] resp = RESP_SLVERR);
    write_error_lines[addr&~64'h3F] = resp;
  endfunction

  function automatic void clear_errors();
    error_lines.delete();
    read_error_lines.delete();
    write_error_lines.delete();
  endfunction

  function automatic logic [1:0] read_resp(longint unsigned line);
    if (read_error_lines.exists(line)) return read_error_lines[line];
    if (error_lines.exists(line)) return RESP_SLVERR;
    return RESP_OKAY;
  endfunction

  function automatic bit chance(int unsigned percent);
    return $urandom_range(99, 0) < percent;
  endfunction

  function automatic bit burst_legal(string kind, longint unsigned addr, int unsigned len,
                                     logic [2:0] size, logic [1:0] burst);
    bit legal = 1;
    if (burst != 2'b01) begin
      tb_fail($sformatf("axi %s burst type %0d at %h, only INCR is used", kind, burst, addr));
      legal = 0;
    end
    if (size != 3'd6) begin
      tb_fail($sformatf("axi %s size %0d at %h, expected 6", kind, size, addr));
      legal = 0;
    end
    if ((addr & 64'hFFF) + 64 * (len + 1) - (addr & 64'h3F) > 4096) begin
      tb_fail($sformatf("axi %s burst at %h of %0d beats crosses 4 KiB", kind, addr, len + 1));
      legal = 0;
    end
    return legal;
  endfunction

  function automatic logic [1:0] burst_write_resp(longint unsigned addr, int unsigned len);
    for (int unsigned i = 0; i <= len; i++) begin
      longint unsigned line = (addr & ~64'h3F) + 64 * i;
      if (write_error_lines.exists(line)) return write_error_lines[line];
      if (error_lines.exists(line)) return RESP_SLVERR;
    end
    return RESP_OKAY;
  endfunction

  // READ CHANNELS
  function automatic int pick_read_id();
    int ready_ids[$];
    if (r_lock_id >= 0) return r_lock_id;
    for (int id = 0; id < IDS; id++)
      if (reads[id].size() != 0 && reads[id][0].due <= cycle &&
          !(hold_reads && reads[id][0].addr < hold_hi && reads[id][0].addr + 64 * (reads[id][0].len + 1) > hold_lo))
        ready_ids.push_back(id);
    if (ready_ids.size() == 0) return -1;
    return ready_ids[$urandom_range(ready_ids.size()-1, 0)];
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      foreach (reads[id]) reads[id].delete();
      reads_outstanding = 0;
      r_lock_id = -1;
      m_axi_arready <= 1'b0;
      m_axi_rvalid <= 1'b0;
      m_axi_rid <= '0;
      m_axi_rdata <= '0;
      m_axi_rresp <= RESP_OKAY;
      m_axi_rlast <= 1'b0;
    end else begin
      int id;

      // Address
      if (m_axi_arvalid && m_axi_arready) begin
        read_burst_t burst;
        void'(burst_legal("read", m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst));
        burst.addr = m_axi_araddr & ~64'h3F;
        burst.len = m_axi_arlen;
        burst.beat = 0;
        burst.due = cycle + longint'($urandom_range(LATENCY_MAX, LATENCY_MIN));
        if (reads[m_axi_arid].size() != 0 && reads[m_axi_arid][$].due > burst.due)
          burst.due = reads[m_axi_arid][$].due;
        reads[m_axi_arid].push_back(burst);
        reads_outstanding++;
        read_bursts++;
        if (reads_outstanding > reads_max) reads_max = reads_outstanding;
        if (reads_outstanding > AXI_RD_OUTSTANDING)
          tb_fail($sformatf("axi %0d reads outstanding, limit %0d", reads_outstanding, AXI_RD_OUTSTANDING));
      end
      m_axi_arready <= chance(ar_ready_percent);

      // Data beat taken
      if (m_axi_rvalid && m_axi_rready) begin
        id = int'(m_axi_rid);
        read_beats++;
        reads[id][0].beat++;
        if (reads[id][0].beat > reads[id][0].len) begin
          void'(reads[id].pop_front());
          reads_outstanding--;
          r_lock_id = -1;
        end else if (!interleave) begin
          r_lock_id = id;
        end
      end

      // Next beat
      if (!m_axi_rvalid || m_axi_rready) begin
        id = chance(r_valid_percent) ? pick_read_id() : -1;
        if (id >= 0) begin
          read_burst_t burst;
          longint unsigned addr;
          logic [1:0] resp;
          burst = reads[id][0];
          addr = burst.addr + 64 * burst.beat;
          resp = read_resp(addr);
          m_axi_rvalid <= 1'b1;
          m_axi_rid <= AXI_ID_W'(id);
          m_axi_rresp <= resp;
          m_axi_rlast <= burst.beat == burst.len;

          // An error beat carries random data, so a design that uses it gives wrong results.
          if (resp != RESP_OKAY) begin
            logic [AXI_DATA_W-1:0] junk;
            for (int w = 0; w < AXI_DATA_W / 32; w++) junk[32*w+:32] = $urandom;
            m_axi_rdata <= junk;
            read_errors++;
            read_error_addrs.push_back(addr);
          end else begin
            m_axi_rdata <= image.read_line(addr);
          end
        end else begin
          m_axi_rvalid <= 1'b0;
          m_axi_rlast <= 1'b0;
        end
      end
    end
  end

  // WRITE CHANNELS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_queue.delete();
      w_queue.delete();
      b_queue.delete();
      m_axi_awready <= 1'b0;
      m_axi_wready <= 1'b0;
      m_axi_bvalid <= 1'b0;
      m_axi_bid <= '0;
      m_axi_bresp <= RESP_OKAY;
    end else begin
      if (m_axi_awvalid && m_axi_awready) begin
        write_burst_t burst;
        void'(burst_legal("write", m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst));
        burst.id = m_axi_awid;
        burst.addr = m_axi_awaddr & ~64'h3F;
        burst.len = m_axi_awlen;
        burst.beat = 0;
        burst.resp = burst_write_resp(burst.addr, burst.len);
        aw_queue.push_back(burst);
        write_bursts++;
      end
      if (m_axi_wvalid && m_axi_wready) w_queue.push_back('{m_axi_wdata, m_axi_wstrb, m_axi_wlast});
      m_axi_awready <= chance(aw_ready_percent);
      m_axi_wready <= chance(w_ready_percent);

      // Beats meet their address in order; an errored burst writes nothing
      while (aw_queue.size() != 0 && w_queue.size() != 0) begin
        write_beat_t beat;
        longint unsigned addr;
        bit last_due;
        beat = w_queue.pop_front();
        addr = aw_queue[0].addr + 64 * aw_queue[0].beat;
        last_due = aw_queue[0].beat == aw_queue[0].len;
        write_beats++;
        if (beat.last != last_due)
          tb_fail($sformatf("axi wlast %0d on beat %0d of a %0d-beat burst at %h", beat.last,
                            aw_queue[0].beat, aw_queue[0].len + 1, aw_queue[0].addr));
        if (aw_queue[0].resp == RESP_OKAY)
          for (int k = 0; k < AXI_DATA_W / 8; k++) if (beat.strb[k]) image.write8(addr + k, beat.data[8*k+:8]);
        aw_queue[0].beat++;
        if (last_due) begin
          write_burst_t done;
          write_resp_t resp;
          done = aw_queue.pop_front();
          resp.id = done.id;
          resp.resp = done.resp;
          resp.due = cycle + longint'($urandom_range(12, 1));
          if (done.resp != RESP_OKAY) begin
            write_errors++;
            write_error_addrs.push_back(done.addr);
          end
          b_queue.push_back(resp);
        end
      end

      if (m_axi_bvalid && m_axi_bready) void'(b_queue.pop_front());
      if (!m_axi_bvalid || m_axi_bready) begin
        if (b_queue.size() != 0 && b_queue[0].due <= cycle && chance(b_valid_percent)) begin
          m_axi_bvalid <= 1'b1;
          m_axi_bid <= b_queue[0].id;
          m_axi_bresp <= b_queue[0].resp;
        end else begin
          m_axi_bvalid <= 1'b0;
        end
      end
    end
  end

endmodule
