// Splitter interleave map: pattern lookup, local row multiply, output address and table mask.
module cnmp_host_sp_map
  import cnmp_pkg::*;
  import cnmp_host_sp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // CONFIGURATION
    input pattern_entry_t [PATTERN_ENTRIES-1:0] regs_pattern,
    input host_table_t    [     NUM_TABLES-1:0] regs_tables,
    input sp_desc_t       [    NUM_TENANTS-1:0] pack_map_desc,

    // PIPELINE
    input  logic            pipe_advance,
    input  logic            sel_map_valid_s1,
    input  sp_sel_item_t    sel_map_item_s1,
    output logic            map_pack_valid_s4,
    output sp_commit_item_t map_pack_item_s4
);

  localparam int GroupSize = PATTERN_ENTRIES / SP_GROUPS;
  localparam int CountBits = 9;  // pattern entry count, up to 256
  localparam int Dim16Bits = 5;  // dim/16, up to 16
  localparam int LowWidth = 37;  // output address bits 42:6 that the bag product reaches
  localparam int HighWidth = AXI_ADDR_W - 6 - LowWidth;

  typedef logic [AXI_ADDR_W-1:0] word_t;

  // Carry-save adder, sum in word 0 and carry in word 1
  function automatic logic [1:0][AXI_ADDR_W-1:0] csa(word_t a, word_t b, word_t c);
    logic [1:0][AXI_ADDR_W-1:0] out;
    out[0] = a ^ b ^ c;
    out[1] = ((a & b) | (a & c) | (b & c)) << 1;
    return out;
  endfunction

  logic valid_s2;
  logic valid_s3;
  sp_commit_item_t item_s2;
  sp_commit_item_t item_s3;
  logic [AXI_ADDR_W-1:6] bag_sum_s2;  // the low six bits of every term are zero
  logic [AXI_ADDR_W-1:6] bag_carry_s2;
  logic [SP_LANES-1:0][LROW_W-1:0] row_carry_s3;
  logic [LowWidth-1:0] addr_low_s3;
  logic addr_cout_s3;
  logic [HighWidth-1:0] addr_high_s3;
  logic [HighWidth-1:0] addr_high_inc_s3;
  logic [SP_GROUPS-1:0][NUM_DEST-1:0] group_s3;

  sp_commit_item_t next_s2;
  // verilator lint_off UNUSEDSIGNAL
  // Record views, each read for a few of its fields, and the top carry of the trees.
  sp_desc_t desc_s1;
  bag_info_t bag_s1;
  desc_info_t desc_info_s1;
  logic [1:0][AXI_ADDR_W-1:0] bag_tree_s1;
  logic [SP_LANES-1:0][1:0][AXI_ADDR_W-1:0] row_tree_s2;
  // verilator lint_on UNUSEDSIGNAL
  logic [SP_GROUPS-1:0][NUM_DEST-1:0] group_s2;
  logic [LowWidth:0] addr_low_s2;
  logic [NUM_DEST-1:0] mask_s3;

  // STAGE 1: PATTERN LOOKUP AND BAG PRODUCT
  assign desc_s1 = pack_map_desc[sel_map_item_s1.ctrl.tenant];
  assign bag_s1 = bag_info_t'(sel_map_item_s1.info);
  assign desc_info_s1 = desc_info_t'(sel_map_item_s1.info);

  // out_ptr + 64 * bag * (dim/16) as five shifted copies of the bag number and the pointer,
  // reduced to a sum and a carry here and added over the next two stages.
  always_comb begin
    word_t [Dim16Bits:0] term;
    logic [1:0][AXI_ADDR_W-1:0] level_a;
    logic [1:0][AXI_ADDR_W-1:0] level_b;
    logic [1:0][AXI_ADDR_W-1:0] level_c;
    for (int b = 0; b < Dim16Bits; b++) begin
      term[b] = desc_s1.dim[4+b] ? (word_t'(bag_s1.number) << (6 + b)) : '0;
    end
    term[Dim16Bits] = desc_s1.out_ptr;
    level_a = csa(term[0], term[1], term[2]);
    level_b = csa(term[3], term[4], term[5]);
    level_c = csa(level_a[0], level_a[1], level_b[0]);
    bag_tree_s1 = csa(level_c[0], level_c[1], level_b[1]);
  end

  always_comb begin
    next_s2 = '0;
    next_s2.ctrl = sel_map_item_s1.ctrl;
    next_s2.info = sel_map_item_s1.info;
    next_s2.table_cfg = regs_tables[desc_info_s1.table_id];
    for (int l = 0; l < SP_LANES; l++) begin
      logic [PATTERN_W-1:0] offset;
      logic [PATTERN_W-1:0] addr;
      logic [  INDEX_W-1:0] index;
      index = sel_map_item_s1.index[l];
      offset = PATTERN_W'(index & ((INDEX_W'(1) << desc_s1.pattern_log2) - 1'b1));
      addr = desc_s1.pattern_base + offset;
      next_s2.lane[l].entry = regs_pattern[addr];
      next_s2.lane[l].row = index >> desc_s1.pattern_log2;
      next_s2.lane[l].weight = sel_map_item_s1.weight[l];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
    end else if (pipe_advance) begin
      valid_s2 <= sel_map_valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (pipe_advance && sel_map_valid_s1) begin
      item_s2 <= next_s2;
      bag_sum_s2 <= bag_tree_s1[0][AXI_ADDR_W-1:6];
      bag_carry_s2 <= bag_tree_s1[1][AXI_ADDR_W-1:6];
    end
  end

  // STAGE 2: PARTIAL PRODUCTS AND TABLE REGION
  // The local row (index >> k) * count + ordinal takes nine shifted copies of (index >> k) and
  // the ordinal, reduced by five carry-save levels to a sum and a carry.
  always_comb begin
    for (int l = 0; l < SP_LANES; l++) begin
      word_t [CountBits:0] term;
      logic [1:0][AXI_ADDR_W-1:0] level_a;
      logic [1:0][AXI_ADDR_W-1:0] level_b;
      logic [1:0][AXI_ADDR_W-1:0] level_c;
      logic [1:0][AXI_ADDR_W-1:0] level_d;
      logic [1:0][AXI_ADDR_W-1:0] level_e;
      logic [1:0][AXI_ADDR_W-1:0] level_f;
      logic [1:0][AXI_ADDR_W-1:0] level_g;
      logic [1:0][AXI_ADDR_W-1:0] level_h;
      logic [CountBits-1:0] count;
      count = item_s2.lane[l].entry.count;
      for (int b = 0; b < CountBits; b++) begin
        term[b] = count[b] ? (word_t'(item_s2.lane[l].row) << b) : '0;
      end
      term[CountBits] = word_t'(item_s2.lane[l].entry.ordinal);
      level_a = csa(term[0], term[1], term[2]);
      level_b = csa(term[3], term[4], term[5]);
      level_c = csa(term[6], term[7], term[8]);
      level_d = csa(level_a[0], level_a[1], level_b[0]);
      level_e = csa(level_b[1], level_c[0], level_c[1]);
      level_f = csa(level_d[0], level_d[1], level_e[0]);
      level_g = csa(level_f[0], level_f[1], level_e[1]);
      level_h = csa(level_g[0], level_g[1], term[CountBits]);
      row_tree_s2[l] = level_h;
    end
  end

  assign addr_low_s2 = {1'b0, bag_sum_s2[6+:LowWidth]} + {1'b0, bag_carry_s2[6+:LowWidth]};

  always_comb begin
    logic [  PATTERN_W:0] first;
    logic [PATTERN_W+1:0] limit;
    first = {1'b0, item_s2.table_cfg.pattern_base};
    limit = {1'b0, first} + ((PATTERN_W + 2)'(1) << item_s2.table_cfg.pattern_log2);
    for (int g = 0; g < SP_GROUPS; g++) begin
      group_s2[g] = '0;
      for (int i = 0; i < GroupSize; i++) begin
        int e;
        // verilator lint_off UNUSEDSIGNAL
        pattern_entry_t entry;
        // verilator lint_on UNUSEDSIGNAL
        e = g * GroupSize + i;
        entry = regs_pattern[e];
        if (entry.valid && int'({entry.channel, entry.rank}) < NUM_DEST &&
            (PATTERN_W + 1)'(e) >= first && (PATTERN_W + 2)'(e) < limit) begin
          group_s2[g][DEST_W'({entry.channel, entry.rank})] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3 <= 1'b0;
    end else if (pipe_advance) begin
      valid_s3 <= valid_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (pipe_advance && valid_s2) begin
      item_s3 <= item_s2;
      for (int l = 0; l < SP_LANES; l++) begin
        item_s3.lane[l].row <= row_tree_s2[l][0][LROW_W-1:0];
        row_carry_s3[l] <= row_tree_s2[l][1][LROW_W-1:0];
      end
      addr_low_s3 <= addr_low_s2[LowWidth-1:0];
      addr_cout_s3 <= addr_low_s2[LowWidth];
      addr_high_s3 <= bag_sum_s2[AXI_ADDR_W-1-:HighWidth] + bag_carry_s2[AXI_ADDR_W-1-:HighWidth];
      addr_high_inc_s3 <= bag_sum_s2[AXI_ADDR_W-1-:HighWidth] +
          bag_carry_s2[AXI_ADDR_W-1-:HighWidth] + 1'b1;
      group_s3 <= group_s2;
    end
  end

  // STAGE 3: LOCAL ROW, OUTPUT ADDRESS AND TABLE MASK
  always_comb begin
    mask_s3 = '0;
    for (int g = 0; g < SP_GROUPS; g++) begin
      mask_s3 = mask_s3 | group_s3[g];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_pack_valid_s4 <= 1'b0;
    end else if (pipe_advance) begin
      map_pack_valid_s4 <= valid_s3;
    end
  end

  always_ff @(posedge clk) begin
    if (pipe_advance && valid_s3) begin
      map_pack_item_s4 <= item_s3;
      map_pack_item_s4.table_mask <= mask_s3;
      map_pack_item_s4.out_addr <= {
        addr_cout_s3 ? addr_high_inc_s3 : addr_high_s3, addr_low_s3, 6'b0
      };
      for (int l = 0; l < SP_LANES; l++) begin
        map_pack_item_s4.lane[l].row <= item_s3.lane[l].row + row_carry_s3[l];
      end
    end
  end

endmodule
