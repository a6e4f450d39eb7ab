// Per-slot release order of deterministic bursts, as proved in the release formal harness.
module cnmp_rank_rr_release_formal_chk
  import cnmp_pkg::*;
(
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   ag_rr_alloc_valid,
    // Only the slot, mode and poison flag of a burst are used.
    /* verilator lint_off UNUSEDSIGNAL */
    input rb_meta_t                               ag_rr_alloc_meta,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic     [ RB_IDX_W-1:0]               alloc_idx,
    input logic                                   wr_rel_fill_valid,
    input logic     [ RB_IDX_W-1:0]               wr_rel_fill_idx,
    input logic                                   wr_rel_fill_uncorr,
    input logic     [NUM_SUBCH-1:0]               ds_rel_discard_valid,
    input logic     [NUM_SUBCH-1:0][RB_IDX_W-1:0] ds_rel_discard_idx,
    input logic                                   pick_valid_q,
    input logic     [ RB_IDX_W-1:0]               pick_idx_q,
    /* verilator lint_off UNUSEDSIGNAL */
    input rr_burst_t                              out_burst
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int SeqWidth = 16;

  // Each deterministic allocation is numbered within its slot, and the handovers of the
  // slot must follow those numbers. A burst that was allocated poisoned, filled with an
  // uncorrectable error or discarded leaves in its own place with the poison flag.
  logic [RB_ENTRIES-1:0][SeqWidth-1:0] entry_seq_q;
  logic [RB_ENTRIES-1:0] entry_det_q;
  logic [RB_ENTRIES-1:0] entry_bad_q;
  logic [RANK_SLOTS-1:0][SeqWidth-1:0] allocated_q;
  logic [RANK_SLOTS-1:0][SeqWidth-1:0] released_q;
  logic [RSLOT_W-1:0] out_slot;

  assign out_slot = out_burst.meta.rank_slot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_seq_q <= '0;
      entry_det_q <= '0;
      entry_bad_q <= '0;
      allocated_q <= '0;
      released_q  <= '0;
    end else begin
      if (wr_rel_fill_valid && wr_rel_fill_uncorr) begin
        entry_bad_q[wr_rel_fill_idx] <= 1'b1;
      end
      for (int subch = 0; subch < NUM_SUBCH; subch++) begin
        if (ds_rel_discard_valid[subch]) begin
          entry_bad_q[ds_rel_discard_idx[subch]] <= 1'b1;
        end
      end
      if (ag_rr_alloc_valid) begin
        entry_det_q[alloc_idx] <= ag_rr_alloc_meta.det;
        entry_bad_q[alloc_idx] <= ag_rr_alloc_meta.poison;
        if (ag_rr_alloc_meta.det) begin
          entry_seq_q[alloc_idx] <= allocated_q[ag_rr_alloc_meta.rank_slot];
          allocated_q[ag_rr_alloc_meta.rank_slot] <=
              allocated_q[ag_rr_alloc_meta.rank_slot] + 1'b1;
        end
      end
      if (pick_valid_q && entry_det_q[pick_idx_q]) begin
        released_q[out_slot] <= released_q[out_slot] + 1'b1;
      end
    end
  end

  a_release_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      (pick_valid_q && entry_det_q[pick_idx_q]) |->
      (released_q[out_slot] != allocated_q[out_slot]) &&
      (entry_seq_q[pick_idx_q] == released_q[out_slot]));

  a_release_poison_in_place :
  assert property (@(posedge clk) disable iff (!rst_n)
      pick_valid_q |-> (out_burst.meta.poison == entry_bad_q[pick_idx_q]));

endmodule
