// Merge input selection of up to four chunks per cycle into the slot lanes.
module cnmp_host_mg_in
  import cnmp_pkg::*;
  import cnmp_host_mg_pkg::*;
#(
    localparam int BusyEntries = MG_BUSY_STAGES * MG_LANES,
    localparam int PortWaitEntries = MG_WAIT_STAGES * MG_LANES,  // s2 entries come first
    localparam int GroupIdxWidth = $clog2(MG_PORTS_PER_LANE),
    localparam int BufferEntries = 2
) (
    input logic clk,
    input logic rst_n,

    // CHANNEL PORTS
    input  logic        [NUM_CHANNELS-1:0] cp_mg_chunk_valid,
    input  host_chunk_t [NUM_CHANNELS-1:0] cp_mg_chunk,
    output logic        [NUM_CHANNELS-1:0] mg_cp_chunk_ready,

    // ADD PIPELINE, writes still due
    input logic     [BusyEntries-1:0] add_in_busy_valid,
    input mg_addr_t [BusyEntries-1:0] add_in_busy_addr,
    input logic     [   MG_BANKS-1:0] add_in_wb_block,

    // WRITER READS
    input  logic     wr_in_rd_valid,
    input  mg_addr_t wr_in_rd_addr,
    output logic     in_wr_rd_go,

    // LANES, s1
    output logic     [ MG_LANES-1:0] in_lane_valid_s1,
    output mg_lane_t [ MG_LANES-1:0] in_lane_s1,
    output logic                     in_wr_rd_valid_s1,
    output logic     [MG_BANK_W-1:0] in_wr_rd_bank_s1,
    output logic     [  MSLOT_W-1:0] in_wr_rd_slot_s1
);

  // Port p is served by lane p mod 4, so populated channels 0 to n-1 spread over the lanes.
  function automatic logic [MG_BANK_W-1:0] bank_of(mg_addr_t addr);
    return addr.slot[MG_BANK_W-1:0] + addr.chunk;
  endfunction

  mg_in_entry_t [NUM_CHANNELS-1:0][BufferEntries-1:0] entry_q;  // header fields the merge reads
  logic [NUM_CHANNELS-1:0][BufferEntries-1:0][MG_BANK_W-1:0] entry_bank_q;
  logic [NUM_CHANNELS-1:0][BufferEntries-1:0] entry_valid_q;
  logic [NUM_CHANNELS-1:0] fill_idx_q;  // entry the next chunk goes to
  logic [NUM_CHANNELS-1:0] head_idx_q;  // oldest entry
  mg_in_entry_t [NUM_CHANNELS-1:0] head_entry;
  host_chunk_t [NUM_CHANNELS-1:0] head;
  logic [NUM_CHANNELS-1:0] head_valid;
  logic [NUM_CHANNELS-1:0] port_push;
  logic [NUM_CHANNELS-1:0] port_take;
  mg_addr_t [NUM_CHANNELS-1:0] port_addr;
  logic [NUM_CHANNELS-1:0][MG_BANK_W-1:0] port_bank;
  logic [NUM_CHANNELS-1:0][NUM_CHANNELS-1:0] port_same_bank;
  logic [NUM_CHANNELS-1:0] port_cand;
  logic [MG_BANK_W-1:0] wr_bank;
  logic [MG_LANES-1:0][MG_PORTS_PER_LANE-1:0] rr_mask_q;  // ports at or after the pointer
  logic [MG_LANES-1:0] lane_single;  // every candidate of the lane on one bank
  logic [MG_LANES-1:0][MG_LANES-1:0] turn_go;  // by first lane, then lane
  logic [MG_LANES-1:0][MG_LANES-1:0][GroupIdxWidth-1:0] turn_idx;
  logic [MG_LANES-1:0][GroupIdxWidth-1:0] lane_idx;
  logic [MG_LANES-1:0][MG_BANK_W-1:0] lane_bank;
  logic [MG_LANES-1:0] lane_go;
  logic [MG_LANE_W-1:0] lane_prio_q;
  mg_in_entry_t [MG_LANES-1:0] lane_entry_q;
  logic [MG_LANES-1:0][MG_BANK_W-1:0] lane_bank_q;

  // BUSY ADDRESSES
  function automatic logic addr_busy(
      mg_addr_t addr, int entries, logic [MG_LANES-1:0] lane_valid, mg_lane_t [MG_LANES-1:0] lane,
      logic [BusyEntries-1:0] busy_valid, mg_addr_t [BusyEntries-1:0] busy_addr);
    logic busy;
    busy = 1'b0;
    for (int l = 0; l < MG_LANES; l++) begin
      busy |= lane_valid[l] && lane[l].chunk.hdr.merge_slot == addr.slot &&
          lane[l].chunk.hdr.chunk == addr.chunk;
    end
    for (int e = 0; e < BusyEntries; e++) begin
      busy |= e < entries && busy_valid[e] && busy_addr[e] == addr;
    end
    return busy;
  endfunction

  // INPUT BUFFERS
  // Every port writes a two-entry buffer, and the lanes pick from its oldest entry. Ready is
  // the buffer not being full, so it comes from flops and no path runs from the offered
  // chunks through the picks back to the ports. The second entry takes the chunk that ready
  // let in while the oldest one waits, which keeps one chunk per cycle per port. An entry is
  // written only from the port, so the picks steer the lane registers and two pointer bits
  // but no buffer data.
  always_comb begin
    for (int p = 0; p < NUM_CHANNELS; p++) begin
      port_push[p] = cp_mg_chunk_valid[p] && entry_valid_q[p] != '1;
      head_entry[p] = entry_q[p][head_idx_q[p]];
      head[p] = mg_in_chunk(head_entry[p]);
      head_valid[p] = entry_valid_q[p][head_idx_q[p]];
    end
  end

  assign mg_cp_chunk_ready = port_push;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid_q <= '0;
      fill_idx_q <= '0;
      head_idx_q <= '0;
    end else begin
      for (int p = 0; p < NUM_CHANNELS; p++) begin
        if (port_push[p]) begin
          entry_valid_q[p][fill_idx_q[p]] <= 1'b1;
          fill_idx_q[p] <= !fill_idx_q[p];
        end
        if (port_take[p]) begin
          entry_valid_q[p][head_idx_q[p]] <= 1'b0;
          head_idx_q[p] <= !head_idx_q[p];
        end
      end
    end
  end

  for (genvar p = 0; p < NUM_CHANNELS; p++) begin : g_port_buf
    for (genvar e = 0; e < BufferEntries; e++) begin : g_entry
      always_ff @(posedge clk) begin
        if (port_push[p] && fill_idx_q[p] == 1'(e)) begin
          entry_q[p][e] <= mg_in_keep(cp_mg_chunk[p]);
          entry_bank_q[p][e] <= bank_of(
              '{slot: cp_mg_chunk[p].hdr.merge_slot, chunk: cp_mg_chunk[p].hdr.chunk}
          );
        end
      end
    end
  end

  // CANDIDATES
  // A chunk waits while an earlier chunk of the same address is in s1 or s2, because the
  // earlier sum can be forwarded only from s6 into s2 or s3. The writer reads the bank without
  // a forward from the adders, so it waits until the last sum has left them. It has the first
  // claim on its bank. A bank whose write buffer would overflow takes no read.
  assign wr_bank = bank_of(wr_in_rd_addr);

  always_comb begin
    for (int p = 0; p < NUM_CHANNELS; p++) begin
      port_addr[p] = '{slot: head[p].hdr.merge_slot, chunk: head[p].hdr.chunk};
      port_bank[p] = entry_bank_q[p][head_idx_q[p]];
      port_cand[p] = head_valid[p] && !addr_busy(
        port_addr[p],
        PortWaitEntries,
        in_lane_valid_s1,
        in_lane_s1,
        add_in_busy_valid,
        add_in_busy_addr
      ) && !add_in_wb_block[port_bank[p]] && !(wr_in_rd_valid && port_bank[p] == wr_bank);
    end
  end

  assign in_wr_rd_go = wr_in_rd_valid && !addr_busy(
      wr_in_rd_addr, BusyEntries, in_lane_valid_s1, in_lane_s1, add_in_busy_valid, add_in_busy_addr
  ) && !add_in_wb_block[wr_bank];

  // LANE PICKS
  // The lanes pick in turn, starting from a lane that rotates every cycle. Each takes the next
  // of its ports by round robin among those whose bank no earlier lane has taken, so a lane
  // loses a cycle only when every one of its ports meets a taken or blocked bank. A lane after
  // the first leaves alone, where it can, a bank that is the only choice of a later lane.
  function automatic logic [GroupIdxWidth:0] rr_pick(logic [MG_PORTS_PER_LANE-1:0] req,
                                                     logic [MG_PORTS_PER_LANE-1:0] mask);
    logic found;
    logic [GroupIdxWidth-1:0] idx;
    found = 1'b0;
    idx   = '0;
    for (int k = MG_PORTS_PER_LANE - 1; k >= 0; k--) begin
      if (req[k]) begin
        idx = GroupIdxWidth'(k);
      end
    end
    for (int k = MG_PORTS_PER_LANE - 1; k >= 0; k--) begin
      if (req[k] && mask[k]) begin
        idx   = GroupIdxWidth'(k);
        found = 1'b1;
      end
    end
    return {found || req != '0, idx};
  endfunction

  // Bank compares between ports and the one-bank test of each lane need no pick, so they run
  // beside the candidate checks.
  always_comb begin
    for (int p = 0; p < NUM_CHANNELS; p++) begin
      for (int q = 0; q < NUM_CHANNELS; q++) begin
        port_same_bank[p][q] = port_bank[p] == port_bank[q];
      end
    end
    for (int l = 0; l < MG_LANES; l++) begin
      lane_single[l] = 1'b1;
      for (int k = 0; k < MG_PORTS_PER_LANE; k++) begin
        for (int j = k + 1; j < MG_PORTS_PER_LANE; j++) begin
          if (port_cand[l+MG_LANES*k] && port_cand[l+MG_LANES*j] &&
              !port_same_bank[l+MG_LANES*k][l+MG_LANES*j]) begin
            lane_single[l] = 1'b0;
          end
        end
      end
    end
  end

  // One chain of picks is built for every first lane, and the lane whose turn it is selects
  // one at the end, so the turn adds no multiplexer in front of the chain.
  always_comb begin
    for (int r = 0; r < MG_LANES; r++) begin
      logic [MG_LANES-1:0][MG_PORTS_PER_LANE-1:0] pick;  // by position, one-hot
      pick = '0;
      for (int i = 0; i < MG_LANES; i++) begin
        int lane;
        logic [MG_PORTS_PER_LANE-1:0] req;
        logic [MG_PORTS_PER_LANE-1:0] spare;  // leaves later lanes their bank
        logic [GroupIdxWidth-1:0] idx;
        logic go;
        lane = (r + i) % MG_LANES;
        for (int k = 0; k < MG_PORTS_PER_LANE; k++) begin
          logic taken;
          logic needed;
          taken  = 1'b0;
          needed = 1'b0;
          for (int j = 0; j < i; j++) begin
            for (int m = 0; m < MG_PORTS_PER_LANE; m++) begin
              taken |= pick[j][m] && port_same_bank[lane+MG_LANES*k][(r+j)%MG_LANES+MG_LANES*m];
            end
          end
          for (int j = i + 1; j < MG_LANES; j++) begin
            for (int m = 0; m < MG_PORTS_PER_LANE; m++) begin
              needed |= lane_single[(r+j)%MG_LANES] && port_cand[(r+j)%MG_LANES+MG_LANES*m] &&
                  port_same_bank[lane+MG_LANES*k][(r+j)%MG_LANES+MG_LANES*m];
            end
          end
          req[k]   = port_cand[lane+MG_LANES*k] && !taken;
          spare[k] = req[k] && !needed;
        end

        {go, idx} = rr_pick(i > 0 && spare != '0 ? spare : req, rr_mask_q[lane]);
        for (int m = 0; m < MG_PORTS_PER_LANE; m++) begin
          pick[i][m] = go && int'(idx) == m;
        end
        turn_go[r][lane]  = go;
        turn_idx[r][lane] = idx;
      end
    end
  end

  always_comb begin
    for (int l = 0; l < MG_LANES; l++) begin
      lane_go[l]   = turn_go[lane_prio_q][l];
      lane_idx[l]  = turn_idx[lane_prio_q][l];
      lane_bank[l] = port_bank[l+MG_LANES*int'(lane_idx[l])];
    end
  end

  // Only the first lane's pick moves its pointer, and that pick is plain round robin over
  // the candidates. Later picks skip taken banks, and if they moved the pointer too, a port
  // whose bank an earlier lane keeps taking could wait without bound.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rr_mask_q   <= '1;
      lane_prio_q <= '0;
    end else begin
      for (int l = 0; l < MG_LANES; l++) begin
        if (lane_go[l] && MG_LANE_W'(l) == lane_prio_q) begin
          for (int k = 0; k < MG_PORTS_PER_LANE; k++) begin
            rr_mask_q[l][k] <= k > int'(lane_idx[l]);
          end
        end
      end
      lane_prio_q <= lane_prio_q + 1'b1;
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_CHANNELS; p++) begin
      port_take[p] = lane_go[p%MG_LANES] && int'(lane_idx[p%MG_LANES]) == p / MG_LANES;
    end
  end

  // LANE REGISTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_lane_valid_s1 <= '0;
    end else begin
      in_lane_valid_s1 <= lane_go;
    end
  end

  for (genvar l = 0; l < MG_LANES; l++) begin : g_lane_reg
    always_ff @(posedge clk) begin
      if (lane_go[l]) begin
        lane_entry_q[l] <= head_entry[l+MG_LANES*int'(lane_idx[l])];
        lane_bank_q[l]  <= lane_bank[l];
      end
    end
  end

  always_comb begin
    for (int l = 0; l < MG_LANES; l++) begin
      in_lane_s1[l] = '{chunk: mg_in_chunk(lane_entry_q[l]), bank: lane_bank_q[l]};
    end
  end

  // WRITER READ
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_wr_rd_valid_s1 <= 1'b0;
    end else begin
      in_wr_rd_valid_s1 <= in_wr_rd_go;
    end
  end

  always_ff @(posedge clk) begin
    if (in_wr_rd_go) begin
      in_wr_rd_bank_s1 <= wr_bank;
      in_wr_rd_slot_s1 <= wr_in_rd_addr.slot;
    end
  end

endmodule
