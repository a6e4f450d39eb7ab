// Per-subchannel read queue and FR-FCFS DRAM command scheduler.
module cnmp_rank_dram_sched
  import cnmp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // CONFIGURATION
    // Only the timing set is used here.
    /* verilator lint_off UNUSEDSIGNAL */
    input rank_cfg_t regs_cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    // READ QUEUE INPUT
    input  logic    ag_ds_req_valid,
    input  rq_req_t ag_ds_req,
    output logic    ds_sched_rq_free,

    // SLOTS
    // Only the abort flags and the tenants are used here.
    /* verilator lint_off UNUSEDSIGNAL */
    input slot_state_t [RANK_SLOTS-1:0] slots_state,
    /* verilator lint_on UNUSEDSIGNAL */

    // RD ISSUE AND DISCARD TO READ RETURN
    output logic                ds_rr_rd_valid,
    output logic [RB_IDX_W-1:0] ds_rr_rd_idx,
    output logic                ds_rr_discard_valid,
    output logic [RB_IDX_W-1:0] ds_rr_discard_idx,

    // DRAM COMMAND PORT
    output logic      rank_dram_cmd_valid,
    output dram_cmd_t rank_dram_cmd,

    // WINDOW CONTROLLER
    input  logic win_ds_open,
    input  logic win_ds_act_allow,
    input  logic win_ds_prea_req,
    output logic ds_win_prea_ready,
    output logic ds_win_prea_issued
);

  localparam int Entries = RQ_ENTRIES;
  localparam int EntryIdxW = $clog2(Entries);
  localparam int Banks = BANKS_PER_SUBCH;
  localparam int BankIdxW = BG_W + BANK_W;
  localparam int HitCap = 4;
  localparam int HitCountW = 3;

  typedef struct packed {
    logic [BankIdxW-1:0]   bank;    // {bg, bank}
    logic [DRAM_ROW_W-1:0] row;
    logic [DRAM_COL_W-1:0] col;
    logic [RB_IDX_W-1:0]   rb_idx;
  } entry_t;

  function automatic entry_t pick_entry(logic [Entries-1:0] sel, entry_t [Entries-1:0] entries);
    entry_t picked;
    picked = '0;
    for (int i = 0; i < Entries; i++) begin
      picked = picked | (sel[i] ? entries[i] : '0);
    end
    return picked;
  endfunction

  // BANK STATE AND TIMING
  logic issue_valid;
  dram_op_e issue_op;
  logic [BankIdxW-1:0] issue_bank;
  logic [DRAM_ROW_W-1:0] issue_row;
  logic [Banks-1:0] bank_open;
  logic [Banks-1:0][DRAM_ROW_W-1:0] bank_row;
  logic [Banks-1:0] rd_ok;
  logic [Banks-1:0] rd_soon;
  logic [Banks-1:0] act_ok;
  logic [Banks-1:0] act_soon;
  logic [Banks-1:0] pre_ok;
  logic [Banks-1:0] pre_soon;
  logic prea_ok;

  cnmp_rank_ds_bank_timer u_bank_timer (
      .clk        (clk),
      .rst_n      (rst_n),
      .regs_timing(regs_cfg.timing),
      .issue_valid(issue_valid),
      .issue_op   (issue_op),
      .issue_bank (issue_bank),
      .issue_row  (issue_row),
      .bank_open  (bank_open),
      .bank_row   (bank_row),
      .rd_ok      (rd_ok),
      .rd_soon    (rd_soon),
      .act_ok     (act_ok),
      .act_soon   (act_soon),
      .pre_ok     (pre_ok),
      .pre_soon   (pre_soon),
      .prea_ok    (prea_ok)
  );

  // READ QUEUE STORAGE
  logic [Entries-1:0] entry_valid_q;
  logic [Entries-1:0] entry_hit_q;  // row open in the entry's bank
  entry_t [Entries-1:0] entry_q;
  logic [Entries-1:0][RSLOT_W-1:0] entry_slot_q;
  logic [Entries-1:0][TENANT_W-1:0] entry_tenant_q;
  logic [Entries-1:0] entry_first_q;  // selected ahead of the other entries

  // ISSUE STAGE
  logic issue_rd;
  logic issue_act;
  logic issue_pre;
  logic issue_prea;

  // ROW HIT CAP
  logic [Banks-1:0][HitCountW-1:0] hit_count_q;
  logic [Banks-1:0] capped;

  for (genvar b = 0; b < Banks; b++) begin : g_capped
    assign capped[b] = hit_count_q[b] >= HitCountW'(HitCap);
  end

  // INSERT
  logic [EntryIdxW-1:0] free_idx;
  logic free_valid;
  logic [Entries-1:0] insert;
  logic [BankIdxW-1:0] insert_bank;
  logic insert_hit;
  logic [Entries-1:0] insert_same_bank;
  logic [TENANT_W-1:0] insert_tenant;
  logic [Entries-1:0] insert_same_tenant;
  logic insert_first;

  cnmp_prio_enc #(
      .N(Entries)
  ) u_free_enc (
      .in_req   (~entry_valid_q),
      .out_idx  (free_idx),
      .out_valid(free_valid)
  );

  assign insert_bank   = {ag_ds_req.bg, ag_ds_req.bank};
  assign insert_tenant = slots_state[ag_ds_req.rank_slot].tenant;

  for (genvar i = 0; i < Entries; i++) begin : g_insert
    assign insert[i] = ag_ds_req_valid && free_valid && (free_idx == EntryIdxW'(i));
    assign insert_same_bank[i] = entry_q[i].bank == insert_bank;
    assign insert_same_tenant[i] = entry_valid_q[i] && (entry_tenant_q[i] == insert_tenant);
  end

  // A burst of a tenant that holds no other entry here is usually the first burst of a
  // tenant that has just become active. It is marked, and the selects take marked entries
  // first, so that it does not wait for every older miss of its bank. The age order and
  // the row-hit cap stay in arrival order.
  assign insert_first = !(|insert_same_tenant);

  // AGE AND SAME-BANK MATRICES
  // An insert rewrites the row and the column of its entry, so the bits of two valid
  // entries are always current. Bits of invalid entries are masked where they are used.
  logic [Entries-1:0][Entries-1:0] older_q;  // older_q[i][j]: entry j is older than entry i
  logic [Entries-1:0][Entries-1:0] same_bank_q;

  always_ff @(posedge clk) begin
    for (int i = 0; i < Entries; i++) begin
      if (insert[i]) begin
        older_q[i] <= ~(Entries'(1) << i);
        same_bank_q[i] <= insert_same_bank;
      end else if (|insert) begin
        older_q[i] <= older_q[i] & ~insert;
        same_bank_q[i] <= (same_bank_q[i] & ~insert) | (insert & {Entries{insert_same_bank[i]}});
      end
    end
  end

  // PER-BANK ELIGIBILITY FOR NEXT CYCLE
  logic [Banks-1:0] hit_wait_q;  // some valid entry hits the open row
  logic [Banks-1:0] rd_elig;
  logic [Banks-1:0] act_elig;
  logic [Banks-1:0] pre_elig;

  assign rd_elig  = bank_open & rd_soon & ~capped;
  assign act_elig = ~bank_open & act_soon & {Banks{win_ds_act_allow}};
  assign pre_elig = bank_open & pre_soon & (~hit_wait_q | capped);

  // PER-ENTRY REQUEST SETS
  logic [Entries-1:0] rd_req;
  logic [Entries-1:0] ap_req;
  logic [Entries-1:0] entry_closed;
  logic [Entries-1:0] miss;
  logic [Entries-1:0] older_miss_d;
  // An older entry of the same bank waits for another row. A new entry is younger than
  // every valid one, so its flag is set from the misses of its bank.
  logic [Entries-1:0] older_miss_q;
  logic [  Banks-1:0] hit_wait_d;

  assign miss = entry_valid_q & ~entry_hit_q;

  for (genvar i = 0; i < Entries; i++) begin : g_sets
    logic [BankIdxW-1:0] bank;

    assign bank = entry_q[i].bank;
    assign entry_closed[i] = !bank_open[bank];
    assign rd_req[i] = entry_valid_q[i] && entry_hit_q[i] && rd_elig[bank];
    assign ap_req[i] = miss[i] && (act_elig[bank] || pre_elig[bank]);
    assign older_miss_d[i] = |(miss & older_q[i] & same_bank_q[i]);
  end

  always_comb begin
    hit_wait_d = '0;
    for (int i = 0; i < Entries; i++) begin
      if (entry_valid_q[i] && entry_hit_q[i]) hit_wait_d[entry_q[i].bank] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      older_miss_q <= '0;
      hit_wait_q   <= '0;
    end else begin
      for (int i = 0; i < Entries; i++) begin
        older_miss_q[i] <= insert[i] ? |(miss & insert_same_bank) : older_miss_d[i];
      end
      hit_wait_q <= hit_wait_d;
    end
  end

  // SELECT STAGE
  logic [Entries-1:0] rd_sel;
  logic rd_sel_valid;
  logic [Entries-1:0] ap_sel;
  logic ap_sel_valid;
  logic [Entries-1:0] rd_req_first;
  logic [Entries-1:0] ap_req_first;
  logic [Entries-1:0] rd_req_pick;
  logic [Entries-1:0] ap_req_pick;

  assign rd_req_first = rd_req & entry_first_q;
  assign ap_req_first = ap_req & entry_first_q;
  assign rd_req_pick  = (|rd_req_first) ? rd_req_first : rd_req;
  assign ap_req_pick  = (|ap_req_first) ? ap_req_first : ap_req;

  cnmp_rank_ds_oldest #(
      .N(Entries)
  ) u_rd_oldest (
      .in_req   (rd_req_pick),
      .in_older (older_q),
      .out_sel  (rd_sel),
      .out_valid(rd_sel_valid)
  );

  cnmp_rank_ds_oldest #(
      .N(Entries)
  ) u_ap_oldest (
      .in_req   (ap_req_pick),
      .in_older (older_q),
      .out_sel  (ap_sel),
      .out_valid(ap_sel_valid)
  );

  // CANDIDATE REGISTERS
  logic rd_cand_valid_q;
  logic [Entries-1:0] rd_cand_sel_q;
  entry_t rd_cand_q;
  logic rd_cand_older_miss_q;
  logic ap_cand_valid_q;
  logic [Entries-1:0] ap_cand_sel_q;
  logic [BankIdxW-1:0] ap_pick_bank;
  logic [DRAM_ROW_W-1:0] ap_pick_row;
  logic [BankIdxW-1:0] ap_cand_bank_q;
  logic [DRAM_ROW_W-1:0] ap_cand_row_q;
  logic ap_cand_act_q;  // ACT for a closed bank, else PRE of an open one

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_cand_valid_q <= 1'b0;
      rd_cand_sel_q   <= '0;
      ap_cand_valid_q <= 1'b0;
      ap_cand_sel_q   <= '0;
    end else begin
      rd_cand_valid_q <= rd_sel_valid;
      rd_cand_sel_q   <= rd_sel;
      ap_cand_valid_q <= ap_sel_valid;
      ap_cand_sel_q   <= ap_sel;
    end
  end

  always_comb begin
    ap_pick_bank = '0;
    ap_pick_row  = '0;
    for (int i = 0; i < Entries; i++) begin
      ap_pick_bank = ap_pick_bank | (ap_sel[i] ? entry_q[i].bank : '0);
      ap_pick_row  = ap_pick_row | (ap_sel[i] ? entry_q[i].row : '0);
    end
  end

  always_ff @(posedge clk) begin
    rd_cand_q <= pick_entry(rd_sel, entry_q);
    rd_cand_older_miss_q <= |(rd_sel & older_miss_q);
    ap_cand_bank_q <= ap_pick_bank;
    ap_cand_row_q <= ap_pick_row;
    ap_cand_act_q <= |(ap_sel & entry_closed);
  end

  // ISSUE
  // Each candidate is checked again against the live state, because the command issued
  // in the select cycle was not visible to the select.
  logic [BankIdxW-1:0] rd_bank;
  logic [BankIdxW-1:0] ap_bank;
  logic rd_live;
  logic ap_entry_live;
  logic act_live;
  logic pre_live;
  logic issue_any_ok;

  assign rd_bank = rd_cand_q.bank;
  assign ap_bank = ap_cand_bank_q;
  assign rd_live = rd_cand_valid_q && |(rd_cand_sel_q & entry_valid_q & entry_hit_q)
      && rd_ok[rd_bank] && !capped[rd_bank];
  assign ap_entry_live = ap_cand_valid_q && |(ap_cand_sel_q & miss);
  assign act_live = ap_entry_live && ap_cand_act_q && !bank_open[ap_bank] && act_ok[ap_bank]
      && win_ds_act_allow;
  assign pre_live = ap_entry_live && !ap_cand_act_q && bank_open[ap_bank] && pre_ok[ap_bank]
      && (!hit_wait_q[ap_bank] || capped[ap_bank]);

  assign issue_any_ok = win_ds_open && !win_ds_prea_req;
  assign issue_prea = win_ds_open && win_ds_prea_req && prea_ok;
  assign issue_rd = issue_any_ok && rd_live;
  assign issue_act = issue_any_ok && !rd_live && act_live;
  assign issue_pre = issue_any_ok && !rd_live && pre_live;

  always_comb begin
    issue_valid = issue_rd || issue_act || issue_pre || issue_prea;
    issue_op = DRAM_NOP;
    issue_bank = '0;
    issue_row = '0;
    rank_dram_cmd = '0;
    if (issue_prea) begin
      issue_op = DRAM_PREA;
    end else if (issue_rd) begin
      issue_op = DRAM_RD;
      issue_bank = rd_bank;
      issue_row = rd_cand_q.row;
      rank_dram_cmd.col = rd_cand_q.col;
    end else if (issue_act || issue_pre) begin
      issue_op   = issue_act ? DRAM_ACT : DRAM_PRE;
      issue_bank = ap_bank;
      issue_row  = ap_cand_row_q;
    end
    rank_dram_cmd.op   = issue_op;
    rank_dram_cmd.bg   = issue_bank[BankIdxW-1-:BG_W];
    rank_dram_cmd.bank = issue_bank[BANK_W-1:0];
    rank_dram_cmd.row  = issue_row;
  end

  // ABORT DISCARD
  // Entries of an aborted slot leave without an RD, one in a cycle with no RD, so that the
  // slot drains even while the window is closed. The pick is registered, and a candidate
  // that has just been taken or lost to an RD is masked for one cycle.
  logic [RANK_SLOTS-1:0] slot_aborted;
  logic [Entries-1:0] discard_req;
  logic [Entries-1:0] discard_sel;
  logic [EntryIdxW-1:0] discard_pick_idx;
  logic discard_pick_valid;
  logic discard_cand_valid_q;
  logic [Entries-1:0] discard_cand_sel_q;
  logic [RB_IDX_W-1:0] discard_cand_rb_q;
  logic issue_discard;

  always_comb begin
    for (int s = 0; s < RANK_SLOTS; s++) begin
      slot_aborted[s] = slots_state[s].aborted;
    end
    for (int i = 0; i < Entries; i++) begin
      discard_req[i] = entry_valid_q[i] && slot_aborted[entry_slot_q[i]]
          && !(discard_cand_valid_q && discard_cand_sel_q[i]);
    end
  end

  cnmp_prio_enc #(
      .N(Entries)
  ) u_discard_enc (
      .in_req   (discard_req),
      .out_idx  (discard_pick_idx),
      .out_valid(discard_pick_valid)
  );

  assign discard_sel = discard_pick_valid ? (Entries'(1) << discard_pick_idx) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      discard_cand_valid_q <= 1'b0;
      discard_cand_sel_q   <= '0;
    end else begin
      discard_cand_valid_q <= discard_pick_valid;
      discard_cand_sel_q   <= discard_sel;
    end
  end

  logic [RB_IDX_W-1:0] discard_pick_rb;

  always_comb begin
    discard_pick_rb = '0;
    for (int i = 0; i < Entries; i++) begin
      discard_pick_rb = discard_pick_rb | (discard_sel[i] ? entry_q[i].rb_idx : '0);
    end
  end

  always_ff @(posedge clk) begin
    discard_cand_rb_q <= discard_pick_rb;
  end

  assign issue_discard = discard_cand_valid_q && |(discard_cand_sel_q & entry_valid_q) && !issue_rd;

  assign rank_dram_cmd_valid = issue_valid;
  assign ds_rr_rd_valid = issue_rd;
  assign ds_rr_rd_idx = rd_cand_q.rb_idx;
  assign ds_rr_discard_valid = issue_discard;
  assign ds_rr_discard_idx = discard_cand_rb_q;
  assign ds_sched_rq_free = issue_rd || issue_discard;
  assign ds_win_prea_ready = prea_ok;
  assign ds_win_prea_issued = issue_prea;

  // ENTRY UPDATE
  logic [Entries-1:0] act_match;
  logic [Entries-1:0] pre_match;
  logic insert_row_open;

  for (genvar i = 0; i < Entries; i++) begin : g_match
    assign pre_match[i] = entry_q[i].bank == ap_bank;
    assign act_match[i] = pre_match[i] && (entry_q[i].row == ap_cand_row_q);
  end

  // A new entry sees the command issued in its own cycle.
  assign insert_row_open = bank_open[insert_bank] && (bank_row[insert_bank] == ag_ds_req.row)
      && !(issue_pre && (ap_bank == insert_bank)) && !issue_prea;
  assign insert_hit = insert_row_open
      || (issue_act && (ap_bank == insert_bank) && (ap_cand_row_q == ag_ds_req.row));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid_q <= '0;
      entry_hit_q   <= '0;
    end else begin
      for (int i = 0; i < Entries; i++) begin
        if (insert[i]) begin
          entry_valid_q[i] <= 1'b1;
          entry_hit_q[i]   <= insert_hit;
        end else begin
          if (issue_rd && rd_cand_sel_q[i]) entry_valid_q[i] <= 1'b0;
          if (issue_discard && discard_cand_sel_q[i]) entry_valid_q[i] <= 1'b0;
          if (issue_act && act_match[i]) begin
            entry_hit_q[i] <= 1'b1;
          end else if ((issue_pre && pre_match[i]) || issue_prea) begin
            entry_hit_q[i] <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < Entries; i++) begin
      if (insert[i]) begin
        entry_q[i] <= '{
            bank: insert_bank,
            row: ag_ds_req.row,
            col: ag_ds_req.col,
            rb_idx: ag_ds_req.rb_idx
        };
        entry_slot_q[i] <= ag_ds_req.rank_slot;
        entry_tenant_q[i] <= insert_tenant;
        entry_first_q[i] <= insert_first;
      end
    end
  end

  // HIT COUNT PER BANK
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hit_count_q <= '0;
    end else begin
      for (int b = 0; b < Banks; b++) begin
        if (issue_prea || ((issue_act || issue_pre) && (ap_bank == BankIdxW'(b)))) begin
          hit_count_q[b] <= '0;
        end else if (issue_rd && rd_cand_older_miss_q && (rd_bank == BankIdxW'(b))
                     && !capped[b]) begin
          hit_count_q[b] <= hit_count_q[b] + HitCountW'(1);
        end
      end
    end
  end

endmodule
