// Merge input selection of up to four chunks per cycle into the slot lanes.
module cnmp_host_mg_in
  import cnmp_pkg::*;
  import cnmp_host_mg_pkg::*;
#(
    localparam int BusyEntries = MG_BUSY_STAGES * MG_LANES,
    localparam int PortWaitEntries = MG_WAIT_STAGES * MG_LANES,  // s2 entries come first
    localparam int GroupIdxWidth = $clog2(MG_PORTS_PER_LANE)
) (
    input logic clk,
    input logic rst_n,

    // CHANNEL PORTS
    input  logic        [NUM_CHANNELS-1:0] cp_mg_chunk_valid,
    input  host_chunk_t [NUM_CHANNELS-1:0] cp_mg_chunk,
    output logic        [NUM_CHANNELS-1:0] mg_cp_chunk_ready,

    // ADD PIPELINE, writes still due
    input logic     [BusyEntries-1:0]                add_in_busy_valid,
    input mg_addr_t [BusyEntries-1:0]                add_in_busy_addr,
    input logic     [   MG_LANES-1:0]                add_in_wb_valid,
    input logic     [   MG_LANES-1:0][MG_BANK_W-1:0] add_in_wb_bank,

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

  mg_addr_t [NUM_CHANNELS-1:0] port_addr;
  logic [NUM_CHANNELS-1:0][MG_BANK_W-1:0] port_bank;
  logic [NUM_CHANNELS-1:0] port_cand;
  logic [MG_BANK_W-1:0] wr_bank;
  logic [MG_LANES-1:0][MG_PORTS_PER_LANE-1:0] group_req;
  logic [MG_LANES-1:0][MG_PORTS_PER_LANE-1:0] group_grant;
  logic [MG_LANES-1:0][GroupIdxWidth-1:0] group_idx;
  logic [MG_LANES-1:0] group_valid;
  logic [MG_LANES-1:0][MG_BANK_W-1:0] lane_bank;
  logic [MG_LANES-1:0] lane_go;
  logic [MG_LANE_W-1:0] lane_prio_q;

  // BUSY ADDRESSES AND BANKS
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

  function automatic logic bank_written(logic [MG_BANK_W-1:0] bank, logic [MG_LANES-1:0] wb_valid,
                                        logic [MG_LANES-1:0][MG_BANK_W-1:0] wb_bank);
    logic hit;
    hit = 1'b0;
    for (int l = 0; l < MG_LANES; l++) begin
      hit |= wb_valid[l] && wb_bank[l] == bank;
    end
    return hit;
  endfunction

  // CANDIDATES
  // A chunk waits while an earlier chunk of the same address is in s1 or s2, because the
  // earlier sum can be forwarded only from s6 into s2 or s3. The writer reads the bank without
  // a forward, so it waits until the last write is done. It has the first claim on its bank.
  assign wr_bank = bank_of(wr_in_rd_addr);

  always_comb begin
    for (int p = 0; p < NUM_CHANNELS; p++) begin
      port_addr[p] = '{slot: cp_mg_chunk[p].hdr.merge_slot, chunk: cp_mg_chunk[p].hdr.chunk};
      port_bank[p] = bank_of(port_addr[p]);
      port_cand[p] = cp_mg_chunk_valid[p] && !addr_busy(
        port_addr[p],
        PortWaitEntries,
        in_lane_valid_s1,
        in_lane_s1,
        add_in_busy_valid,
        add_in_busy_addr
      ) && !bank_written(
        port_bank[p], add_in_wb_valid, add_in_wb_bank
      ) && !(wr_in_rd_valid && port_bank[p] == wr_bank);
    end
  end

  assign in_wr_rd_go = wr_in_rd_valid && !addr_busy(
      wr_in_rd_addr, BusyEntries, in_lane_valid_s1, in_lane_s1, add_in_busy_valid, add_in_busy_addr
  ) && !bank_written(
      wr_bank, add_in_wb_valid, add_in_wb_bank
  );

  // LANE ARBITERS
  for (genvar l = 0; l < MG_LANES; l++) begin : g_lane
    for (genvar k = 0; k < MG_PORTS_PER_LANE; k++) begin : g_port
      assign group_req[l][k] = port_cand[l+MG_LANES*k];
    end

    cnmp_arb_rr #(
        .N(MG_PORTS_PER_LANE)
    ) u_arb (
        .clk          (clk),
        .rst_n        (rst_n),
        .in_req       (group_req[l]),
        .in_advance   (lane_go[l]),
        .out_grant    (group_grant[l]),
        .out_grant_idx(group_idx[l]),
        .out_valid    (group_valid[l])
    );

    assign lane_bank[l] = port_bank[l+MG_LANES*int'(group_idx[l])];
  end

  // BANK CONFLICTS BETWEEN LANES
  // The lane priority rotates every cycle, and a lane that meets a higher lane on its bank
  // waits for the next cycle.
  always_comb begin
    for (int l = 0; l < MG_LANES; l++) begin
      lane_go[l] = group_valid[l];
      for (int j = 0; j < MG_LANES; j++) begin
        if (j != l && MG_LANE_W'(j - int'(lane_prio_q)) < MG_LANE_W'(l - int'(lane_prio_q)) &&
            group_valid[j] && lane_bank[j] == lane_bank[l]) begin
          lane_go[l] = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_prio_q <= '0;
    end else begin
      lane_prio_q <= lane_prio_q + 1'b1;
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_CHANNELS; p++) begin
      mg_cp_chunk_ready[p] = lane_go[p%MG_LANES] && group_grant[p%MG_LANES][p/MG_LANES];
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
        in_lane_s1[l] <= '{chunk: cp_mg_chunk[l+MG_LANES*int'(group_idx[l])], bank: lane_bank[l]};
      end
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
