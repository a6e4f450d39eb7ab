// Widths, pipeline stages and the step record of the reduction datapath.
package cnmp_rank_rd_pkg;
  import cnmp_pkg::*;

  // ACCUMULATOR GEOMETRY
  localparam int HALVES = 2;  // 16-element halves of an accumulator word
  localparam int HALF_LANES = LANES / HALVES;
  localparam int HALF_W = ACC_WORD_W / HALVES;
  localparam int WORD_W = $clog2(ACC_WORDS_PER_COPY);
  localparam int ACC_ADDR_W = $clog2(ACC_BANK_DEPTH);  // {slot, word}
  localparam int HALFWORDS_PER_COPY = ACC_WORDS_PER_COPY * HALVES;
  localparam int TERM_POS_W = COPY_W + WORD_W + 1;  // slot ring position in halves
  localparam int RING_HALVES = ACC_COPIES * HALFWORDS_PER_COPY;
  localparam int RING_HALVES_W = TERM_POS_W + 1;  // 0 to 64 halves in use
  localparam int DIM16_W = DIM_W - 4;  // dim in halves, 1 to 16
  localparam int JW = 7;  // element half index of a pass, up to 127 for INT4
  localparam int PASS_W = 2;
  localparam int OUTSTANDING_W = 8;

  // PIPELINE STAGES
  localparam int DEQ_LATENCY = 4;
  localparam int MUL_LATENCY = 3;
  localparam int ADD_LATENCY = 3;
  localparam int STAGE_DEQ = 1;  // unpacked integer lanes enter the dequantizer
  localparam int STAGE_RAW_LAST = STAGE_DEQ + DEQ_LATENCY - 1;  // FP lanes unpacked here
  localparam int STAGE_MUL = STAGE_DEQ + DEQ_LATENCY;
  localparam int STAGE_ADD = STAGE_MUL + MUL_LATENCY;
  localparam int STAGE_READ = STAGE_ADD - 2;  // accumulator read issued
  localparam int STAGE_DONE = STAGE_ADD + ADD_LATENCY;  // sum pushed to the write-back buffer
  localparam int HAZARD_GAP = 3;  // closest distance of two read-modify-writes of one half

  // Reduction state of one slot that the step unit reads and writes back.
  typedef struct packed {
    logic [ACC_COPIES-1:0][HALFWORDS_PER_COPY-1:0] init;  // half holds a sum
    logic [TERM_POS_W-1:0] tail;  // ring position of the term being written
    logic [ROW_BURSTS_W-1:0] term_bursts;  // bursts of that term issued
  } slot_row_t;

  localparam logic [FP32_W-1:0] FP32_ONE = 32'h3F80_0000;
  localparam logic [FP32_W-1:0] FP32_NEG_ZERO = 32'h8000_0000;

  // One pass (or half of a split pass) of a burst through the lanes.
  typedef struct packed {
    logic valid;
    logic [RSLOT_W-1:0] slot;
    logic [COPY_W-1:0] copy;
    logic [COPY_W-1:0] bank;  // placed from stage 2 on
    logic [WORD_W-1:0] word;
    logic [HALVES-1:0] halves;  // halves written
    logic [HALVES-1:0] first;  // half takes the term as it is
    logic read;  // accumulator read needed
    logic swap;  // element halves land in the opposite lane halves
    fmt_e fmt;
    logic [FP32_W-1:0] weight;  // FP32 one for unweighted bags
    logic last;  // last step of the burst
    logic end_mark;
    logic poison;
    logic [CAUSE_W-1:0] cause;
    logic term;  // completes a deterministic term
  } rd_step_t;

endpackage
