// AXI4 read-only memory with random AR backpressure, latency and beat interleaving across IDs.
module tb_df_axi_mem
  import cnmp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic [  AXI_ID_W-1:0] m_axi_arid,
    input  logic [AXI_ADDR_W-1:0] m_axi_araddr,
    input  logic [           7:0] m_axi_arlen,
    input  logic [           2:0] m_axi_arsize,
    input  logic [           1:0] m_axi_arburst,
    input  logic                  m_axi_arvalid,
    output logic                  m_axi_arready,
    output logic [  AXI_ID_W-1:0] m_axi_rid,
    output logic [AXI_DATA_W-1:0] m_axi_rdata,
    output logic [           1:0] m_axi_rresp,
    output logic                  m_axi_rlast,
    output logic                  m_axi_rvalid,
    input  logic                  m_axi_rready
);

  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlvErr = 2'b10;

  typedef struct {
    int unsigned id;
    longint unsigned line;
    int unsigned beats;
    int unsigned sent;
    longint unsigned due;
  } burst_t;

  // KNOBS
  int unsigned ar_ready_pct = 100;
  int unsigned r_valid_pct = 100;
  int unsigned latency_min = 4;
  int unsigned latency_max = 40;
  bit trace = 1'b0;

  // MEMORY
  logic [AXI_DATA_W-1:0] lines[longint unsigned];
  bit err_lines[longint unsigned];
  bit mapped[longint unsigned];

  // STATISTICS AND ERRORS
  int unsigned errors = 0;
  int unsigned stray_beats = 0;
  int unsigned ar_count = 0;
  int unsigned beat_count = 0;
  int unsigned outstanding = 0;
  int unsigned max_outstanding = 0;
  longint unsigned cycle = 0;

  burst_t pending[$];

  function automatic void write32(longint unsigned addr, logic [31:0] value);
    longint unsigned line;
    int unsigned word;
    line = addr >> 6;
    word = int'((addr >> 2) & 15);
    if (!lines.exists(line)) lines[line] = '0;
    lines[line][32*word+:32] = value;
    mapped[line] = 1'b1;
  endfunction

  function automatic void map_range(longint unsigned addr, longint unsigned bytes);
    for (longint unsigned l = addr >> 6; l <= (addr + bytes + 63) >> 6; l++) begin
      mapped[l] = 1'b1;
      if (!lines.exists(l)) lines[l] = '0;
    end
  endfunction

  function automatic void set_error(longint unsigned addr);
    if (trace) $display("axi_mem: error line %h", addr >> 6);
    err_lines[addr>>6] = 1'b1;
  endfunction

  function automatic void clear();
    lines.delete();
    err_lines.delete();
    mapped.delete();
  endfunction

  // Oldest burst of its ID, so beats of one ID stay in order while IDs interleave.
  function automatic bit oldest_of_id(int unsigned k);
    for (int unsigned j = 0; j < k; j++) begin
      if (pending[j].id == pending[k].id) return 1'b0;
    end
    return 1'b1;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending.delete();
      outstanding = 0;
      m_axi_arready <= 1'b0;
      m_axi_rvalid <= 1'b0;
      m_axi_rid <= '0;
      m_axi_rdata <= '0;
      m_axi_rresp <= RespOkay;
      m_axi_rlast <= 1'b0;
    end else begin
      cycle++;

      // Address handshake of the cycle that ends now
      if (m_axi_arvalid && m_axi_arready) begin
        burst_t b;
        longint unsigned first;
        first = longint'(m_axi_araddr) >> 6;
        if (m_axi_arsize != 3'd6 || m_axi_arburst != 2'b01 || m_axi_araddr[5:0] != '0) begin
          $display("ERROR axi_mem: bad AR form addr %h size %0d burst %0d", m_axi_araddr,
                   m_axi_arsize, m_axi_arburst);
          errors++;
        end
        if (((first & 63) + longint'(m_axi_arlen)) >= 64) begin
          $display("ERROR axi_mem: burst at %h len %0d crosses 4 KiB", m_axi_araddr, m_axi_arlen);
          errors++;
        end
        b.id = int'(m_axi_arid);
        b.line = first;
        b.beats = int'(m_axi_arlen) + 1;
        b.sent = 0;
        b.due = cycle + longint'($urandom_range(latency_max, latency_min));
        pending.push_back(b);
        ar_count++;
        outstanding++;
        if (outstanding > max_outstanding) max_outstanding = outstanding;
      end

      if (m_axi_rvalid && !m_axi_rready) begin
        $display("ERROR axi_mem: rready low with rvalid");
        errors++;
      end

      // Next beat
      m_axi_rvalid <= 1'b0;
      m_axi_rlast  <= 1'b0;
      if ($urandom_range(99) < r_valid_pct) begin
        int unsigned choices[$];
        choices.delete();
        for (int unsigned k = 0; k < pending.size(); k++) begin
          if (pending[k].due <= cycle && oldest_of_id(k)) choices.push_back(k);
        end
        if (choices.size() != 0) begin
          int unsigned k;
          longint unsigned line;
          burst_t b;
          logic [AXI_DATA_W-1:0] data;
          k = choices[$urandom_range(choices.size()-1)];
          b = pending[k];
          line = b.line + longint'(b.sent);
          if (!mapped.exists(line)) stray_beats++;
          data = lines.exists(line) ? lines[line] : '0;
          // A failing beat carries inverted data, so a design that ignores rresp is caught.
          if (err_lines.exists(line)) data = ~data;
          m_axi_rvalid <= 1'b1;
          m_axi_rid <= AXI_ID_W'(b.id);
          m_axi_rdata <= data;
          m_axi_rresp <= err_lines.exists(line) ? RespSlvErr : RespOkay;
          b.sent++;
          pending[k] = b;
          if (trace)
            $display("axi_mem: beat id %0d line %h %0d of %0d", b.id, line, b.sent, b.beats);
          beat_count++;
          if (b.sent == b.beats) begin
            m_axi_rlast <= 1'b1;
            pending.delete(k);
            outstanding--;
          end
        end
      end

      m_axi_arready <= $urandom_range(99) < ar_ready_pct;
    end
  end

endmodule
