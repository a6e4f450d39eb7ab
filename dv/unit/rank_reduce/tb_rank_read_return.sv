// Testbench of the read return with DRAM, address generator and reduction stand-ins.
module tb_rank_read_return;
  import cnmp_pkg::*;
  import cnmp_hsiao_pkg::*;

  import "DPI-C" function int unsigned model_fp16(input int unsigned half);

  localparam int Entries = 2000;  // allocations per run
  localparam int DetSlots = 8;  // slots 0 to 7 are deterministic

  // Slots 2 and 30 are aborted, and about half of their bursts are discarded from the queue.
  function automatic bit slot_aborted(int slot);
    return slot == 2 || slot == 30;
  endfunction

  // PLUSARGS
  int   read_latency;
  int   p_alloc;
  int   p_ready;
  int   p_single;  // percent of bursts with one flipped bit in a beat
  int   p_double;
  int   p_issue;  // percent of cycles an RD issues once the bus allows it

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #938 clk = !clk;

  // DUT
  logic [NUM_SUBCH-1:0] dram_rank_rd_valid;
  logic [NUM_SUBCH-1:0][DRAM_DATA_W-1:0] dram_rank_rd_data;
  logic rr_ag_free_valid;
  logic [RB_IDX_W-1:0] rr_ag_free_idx;
  logic ag_rr_alloc_valid;
  rb_meta_t ag_rr_alloc_meta;
  logic alloc_pending_q;  // an allocation waits for a free entry, as the address generator does
  int pending_number;
  logic [NUM_SUBCH-1:0] ds_rr_rd_valid;
  logic [NUM_SUBCH-1:0][RB_IDX_W-1:0] ds_rr_rd_idx;
  logic [NUM_SUBCH-1:0] ds_rr_discard_valid;
  logic [NUM_SUBCH-1:0][RB_IDX_W-1:0] ds_rr_discard_idx;
  slot_state_t [RANK_SLOTS-1:0] slots_state;
  logic [1:0] rr_sched_rb_free;
  logic rr_rd_valid;
  rr_burst_t rr_rd_burst;
  logic rd_rr_ready;
  logic rr_regs_ecc_corr_valid;
  logic [TENANT_W-1:0] rr_regs_ecc_corr_tenant;
  logic [4:0] rr_regs_ecc_corr_count;
  logic rr_regs_ecc_uncorr_valid;
  logic [TENANT_W-1:0] rr_regs_ecc_uncorr_tenant;

  assign ag_rr_alloc_valid = alloc_pending_q && rr_ag_free_valid;

  cnmp_rank_read_return u_dut (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .dram_rank_rd_valid       (dram_rank_rd_valid),
      .dram_rank_rd_data        (dram_rank_rd_data),
      .rr_ag_free_valid         (rr_ag_free_valid),
      .rr_ag_free_idx           (rr_ag_free_idx),
      .ag_rr_alloc_valid        (ag_rr_alloc_valid),
      .ag_rr_alloc_meta         (ag_rr_alloc_meta),
      .ds_rr_rd_valid           (ds_rr_rd_valid),
      .ds_rr_rd_idx             (ds_rr_rd_idx),
      .ds_rr_discard_valid      (ds_rr_discard_valid),
      .ds_rr_discard_idx        (ds_rr_discard_idx),
      .slots_state              (slots_state),
      .rr_sched_rb_free         (rr_sched_rb_free),
      .rr_rd_valid              (rr_rd_valid),
      .rr_rd_burst              (rr_rd_burst),
      .rd_rr_ready              (rd_rr_ready),
      .rr_regs_ecc_corr_valid   (rr_regs_ecc_corr_valid),
      .rr_regs_ecc_corr_tenant  (rr_regs_ecc_corr_tenant),
      .rr_regs_ecc_corr_count   (rr_regs_ecc_corr_count),
      .rr_regs_ecc_uncorr_valid (rr_regs_ecc_uncorr_valid),
      .rr_regs_ecc_uncorr_tenant(rr_regs_ecc_uncorr_tenant)
  );

  // ALLOCATIONS
  // Each allocation carries its own number in the weight field, so a released burst can be
  // matched to what was allocated.
  typedef struct {
    rb_meta_t meta;
    logic [PAYLOAD_W-1:0] data;
    int entry;
    int param;  // allocation number of the row's parameter burst, or -1
    int flips;  // bits flipped, one per beat
    bit uncorrectable;
    bit discard;  // dropped from its read queue instead of read
    bit released;
  } alloc_t;

  alloc_t allocs[Entries];
  int alloc_count = 0;
  int released_count = 0;
  int freed_count = 0;
  int errors = 0;
  int cycle = 0;
  int corr_expected = 0;
  int corr_seen = 0;
  int uncorr_expected = 0;
  int uncorr_seen = 0;
  int det_order_checked = 0;
  int discard_checked = 0;
  int param_checked = 0;
  int both_complete = 0;  // cycles in which a subchannel's burst waits for the write port

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, message);
  endfunction

  function automatic bit is_nan(logic [31:0] value);
    return value[30:23] == 8'hFF && value[22:0] != '0;
  endfunction

  function automatic bit chance(int percent);
    return ($urandom % 100) < percent;
  endfunction

  // Row generator state: the row being allocated
  int row_left = 0;
  int row_param = -1;
  int row_slot;
  fmt_e row_fmt;
  int row_bursts;
  int row_next_burst;
  int det_order[RANK_SLOTS][$];  // deterministic allocations not yet released

  // DRAM COMMAND AND DATA
  int issue_queue[NUM_SUBCH][$];  // allocation numbers waiting for an RD
  int issue_gap[NUM_SUBCH];
  int return_at[NUM_SUBCH][$];
  int return_alloc[NUM_SUBCH][$];
  int return_half[NUM_SUBCH];

  function automatic logic [BEAT_W-1:0] beat_code(logic [31:0] data, int flips_in_beat);
    logic [BEAT_W-1:0] code;
    code = {1'b0, hsiao_check(data), data};
    for (int flip = 0; flip < flips_in_beat; flip++) begin
      code[(flip*13+5)%(BEAT_W-1)] ^= 1'b1;
    end
    return code;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      alloc_pending_q <= 1'b0;
      ds_rr_rd_valid <= '0;
      ds_rr_discard_valid <= '0;
      dram_rank_rd_valid <= '0;
      rd_rr_ready <= 1'b0;
    end else begin
      cycle++;

      // released bursts
      if (rr_rd_valid && rd_rr_ready) begin
        automatic int number = int'(rr_rd_burst.meta.weight);
        if (number < 0 || number >= alloc_count || allocs[number].released) begin
          fail($sformatf("released burst %0d unknown or twice", number));
        end else begin
          automatic alloc_t expected = allocs[number];
          allocs[number].released = 1'b1;
          released_count++;
          if (rr_rd_burst.meta.poison !== (expected.meta.poison || expected.uncorrectable
                                           || expected.discard)) begin
            fail($sformatf("burst %0d poison %0b", number, rr_rd_burst.meta.poison));
          end
          if (expected.discard) begin
            if (!rr_rd_burst.meta.marker || rr_rd_burst.data !== '0
                || (!expected.meta.poison && rr_rd_burst.meta.cause !== CAUSE_ABORT)) begin
              fail($sformatf("discarded burst %0d marker %0b cause %0d", number,
                             rr_rd_burst.meta.marker, rr_rd_burst.meta.cause));
            end
            discard_checked++;
          end
          if (expected.uncorrectable && !expected.meta.poison
              && rr_rd_burst.meta.cause !== CAUSE_ECC) begin
            fail($sformatf("burst %0d cause %0d", number, rr_rd_burst.meta.cause));
          end
          if (!expected.meta.marker && !expected.uncorrectable && !expected.discard
              && rr_rd_burst.data !== expected.data) begin
            fail($sformatf("burst %0d data mismatch", number));
          end
          if (expected.meta.marker && rr_rd_burst.data !== '0) begin
            fail($sformatf("marker %0d carries data", number));
          end
          if (expected.param >= 0) begin
            automatic logic [PAYLOAD_W-1:0] param_data = allocs[expected.param].data;
            automatic logic [31:0] scale;
            automatic logic [31:0] bias;
            if (expected.meta.fmt == FMT_INT8) begin
              scale = param_data[56*8+:32];
              bias  = param_data[60*8+:32];
            end else begin
              scale = model_fp16(32'(param_data[60*8+:16]));
              bias  = model_fp16(32'(param_data[62*8+:16]));
            end
            // a NaN parameter may keep its payload, and the dequantizer canonicalizes it
            if (!allocs[expected.param].uncorrectable && !allocs[expected.param].discard
                && !expected.discard && (!(rr_rd_burst.scale === scale || (is_nan(
                    scale
                ) && is_nan(
                    rr_rd_burst.scale
                ))) || !(rr_rd_burst.bias === bias || (is_nan(
                    bias
                ) && is_nan(
                    rr_rd_burst.bias
                ))))) begin
              fail($sformatf(
                   "burst %0d scale %08h bias %08h expected %08h %08h",
                   number,
                   rr_rd_burst.scale,
                   rr_rd_burst.bias,
                   scale,
                   bias
                   ));
            end
            param_checked++;
          end
          if (expected.meta.det) begin
            automatic int slot = expected.meta.rank_slot;
            if (det_order[slot].size() == 0 || det_order[slot][0] != number) begin
              fail($sformatf("slot %0d released %0d out of allocation order", slot, number));
            end else begin
              void'(det_order[slot].pop_front());
            end
            det_order_checked++;
          end
        end
      end
      freed_count += int'(rr_sched_rb_free);
      if (u_dut.ecc_wr_valid == '1) both_complete++;
      if (rr_regs_ecc_corr_valid) corr_seen += int'(rr_regs_ecc_corr_count);
      if (rr_regs_ecc_uncorr_valid) uncorr_seen++;
      rd_rr_ready <= chance(p_ready);

      // the entry taken is the free list head in the cycle the allocation is seen
      if (ag_rr_alloc_valid) begin
        automatic int number = pending_number;
        allocs[number].entry = int'(rr_ag_free_idx);
        if (!allocs[number].meta.marker) begin
          issue_queue[allocs[number].meta.subch].push_back(number);
        end
      end

      // allocation
      if (ag_rr_alloc_valid) alloc_pending_q <= 1'b0;
      if ((!alloc_pending_q || ag_rr_alloc_valid) && (alloc_count < Entries - 16 || row_left != 0)
          && chance(
              p_alloc
          )) begin
        automatic alloc_t entry;
        automatic int number = alloc_count;
        if (row_left == 0) begin
          row_slot = $urandom % RANK_SLOTS;
          row_fmt = fmt_e'($urandom % 5);
          row_bursts = 1 + ($urandom % 6);
          row_left = chance(5) ? 1 : row_bursts;
          row_next_burst = 0;
          row_param = -1;
        end
        entry.meta = '0;
        entry.meta.tenant = 4'(row_slot);
        entry.meta.rank_slot = RSLOT_W'(row_slot);
        entry.meta.fmt = row_fmt;
        entry.meta.dim = DIM_W'(16);
        entry.meta.row_bursts = ROW_BURSTS_W'(row_bursts);
        entry.meta.weight = 32'(number);
        entry.meta.det = row_slot < DetSlots;
        entry.meta.subch = 1'($urandom);
        entry.meta.marker = (row_left == 1 && row_next_burst == 0 && row_bursts != 1);
        entry.meta.poison = entry.meta.marker && chance(50);
        entry.param = -1;
        if (entry.meta.marker) begin
          entry.meta.cause = entry.meta.poison ? CAUSE_BOUNDS : CAUSE_NONE;
        end else if (row_fmt == FMT_INT8 || row_fmt == FMT_INT4) begin
          if (row_next_burst == 0) begin
            entry.meta.param_burst = 1'b1;
            entry.meta.burst_idx = BURST_IDX_W'(row_bursts - 1);
            row_param = number;
          end else begin
            entry.meta.param_idx = RB_IDX_W'(allocs[row_param].entry);
            entry.meta.burst_idx = BURST_IDX_W'(row_next_burst - 1);
          end
          entry.param = row_param;
        end else begin
          entry.meta.burst_idx = BURST_IDX_W'(row_next_burst);
        end
        for (int word = 0; word < PAYLOAD_W / 32; word++) begin
          entry.data[32*word+:32] = $urandom;
        end
        entry.entry = -1;
        entry.flips = chance(p_single) ? 1 + ($urandom % 3) : 0;
        entry.uncorrectable = !entry.meta.marker && chance(p_double);
        entry.discard = !entry.meta.marker && slot_aborted(row_slot) && chance(50);
        entry.released = 1'b0;
        if (entry.meta.marker || entry.discard) begin
          entry.flips = 0;
          entry.uncorrectable = 1'b0;
        end
        allocs[number] = entry;
        alloc_count++;
        row_next_burst++;
        row_left--;
        if (!entry.meta.marker) begin
          corr_expected += entry.flips;
          if (entry.uncorrectable) uncorr_expected++;
        end
        if (entry.meta.det) det_order[row_slot].push_back(number);
        alloc_pending_q <= 1'b1;
        pending_number = number;
        ag_rr_alloc_meta <= entry.meta;
      end

      // RD issue and read data, two cycles per burst on each subchannel
      for (int subch = 0; subch < NUM_SUBCH; subch++) begin
        ds_rr_rd_valid[subch] <= 1'b0;
        ds_rr_discard_valid[subch] <= 1'b0;
        if (issue_gap[subch] > 0) issue_gap[subch]--;
        if (issue_queue[subch].size() != 0 && allocs[issue_queue[subch][0]].discard
            && chance(p_issue)) begin
          automatic int number = issue_queue[subch].pop_front();
          ds_rr_discard_valid[subch] <= 1'b1;
          ds_rr_discard_idx[subch]   <= RB_IDX_W'(allocs[number].entry);
        end else if (issue_queue[subch].size() != 0 && !allocs[issue_queue[subch][0]].discard
                     && issue_gap[subch] == 0 && chance(p_issue)) begin
          automatic int number = issue_queue[subch].pop_front();
          ds_rr_rd_valid[subch] <= 1'b1;
          ds_rr_rd_idx[subch]   <= RB_IDX_W'(allocs[number].entry);
          return_at[subch].push_back(cycle + read_latency);
          return_alloc[subch].push_back(number);
          issue_gap[subch] = 2 + ((p_issue < 100 && chance(30)) ? $urandom % 4 : 0);
        end

        dram_rank_rd_valid[subch] <= 1'b0;
        if (return_at[subch].size() != 0 && return_at[subch][0] <= cycle) begin
          automatic int number = return_alloc[subch][0];
          for (int beat = 0; beat < BEATS_PER_CYCLE; beat++) begin
            automatic int index = BEATS_PER_CYCLE * return_half[subch] + beat;
            automatic int flips = 0;
            if (index < allocs[number].flips) flips = 1;
            if (allocs[number].uncorrectable && index == 15) flips = 2;
            dram_rank_rd_data[subch][BEAT_W*beat+:BEAT_W] <= beat_code(
                allocs[number].data[32*index+:32], flips
            );
          end
          dram_rank_rd_valid[subch] <= 1'b1;
          if (return_half[subch] == 1) begin
            void'(return_at[subch].pop_front());
            void'(return_alloc[subch].pop_front());
          end
          return_half[subch] = 1 - return_half[subch];
        end
      end
    end
  end

  // SEQUENCE
  initial begin
    read_latency = 12;
    p_alloc = 60;
    p_ready = 70;
    p_single = 10;
    p_double = 3;
    void'($value$plusargs("latency=%d", read_latency));
    p_issue = 70;
    void'($value$plusargs("ready=%d", p_ready));
    void'($value$plusargs("alloc=%d", p_alloc));
    void'($value$plusargs("issue=%d", p_issue));
    for (int subch = 0; subch < NUM_SUBCH; subch++) begin
      issue_gap[subch]   = 0;
      return_half[subch] = 0;
    end
    dram_rank_rd_valid = '0;
    dram_rank_rd_data = '0;
    alloc_pending_q = 1'b0;
    ag_rr_alloc_meta = '0;
    ds_rr_rd_valid = '0;
    ds_rr_rd_idx = '0;
    ds_rr_discard_valid = '0;
    ds_rr_discard_idx = '0;
    for (int slot = 0; slot < RANK_SLOTS; slot++) begin
      slots_state[slot] = '0;
      slots_state[slot].active = 1'b1;
      slots_state[slot].det = slot < DetSlots;
      slots_state[slot].aborted = slot_aborted(slot);
    end
    rd_rr_ready = 1'b0;

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    begin
      automatic int waited = 0;
      while ((alloc_count < Entries - 16 || row_left != 0 || released_count < alloc_count
              || freed_count < alloc_count) && waited < 200000) begin
        @(posedge clk);
        waited++;
      end
    end
    repeat (10) @(posedge clk);
    $display("read return: %0d allocated, %0d released, %0d freed, %0d in order, %0d with params",
             alloc_count, released_count, freed_count, det_order_checked, param_checked);
    $display("read return: %0d discarded", discard_checked);
    if (discard_checked == 0) fail("no burst was discarded");
    $display("read return: %0d write port waits, %0d corrected beats, %0d uncorrectable bursts",
             both_complete, corr_seen, uncorr_seen);
    if (released_count != alloc_count) fail("not every allocation was released");
    if (freed_count != alloc_count) fail($sformatf("%0d entries freed", freed_count));
    if (u_dut.u_release.busy_q != '0) fail("entries still busy");
    if (corr_seen != corr_expected) begin
      fail($sformatf("%0d corrected beats counted, %0d injected", corr_seen, corr_expected));
    end
    if (uncorr_seen != uncorr_expected) begin
      fail($sformatf("%0d uncorrectable bursts counted, %0d injected", uncorr_seen, uncorr_expected
           ));
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
