// Mailbox entry state kept in flops beside the shared packet RAM.
package cnmp_rank_mbx_pkg;

  import cnmp_pkg::*;

  localparam int MBX_RAM_W = HDR_W + PAYLOAD_W;

  typedef struct packed {
    logic [RSLOT_W-1:0] rank_slot;
    logic [COUNT_W-1:0] count;  // 0 for an end-only packet
    logic last;
    logic [ROW_BURSTS_W-1:0] bursts;  // row cost, at least 1
    logic [DIM_W-5:0] term_halves;  // term size of a deterministic row, dim/16
  } mbx_entry_t;

endpackage
