// Channel port sizes and the records passed between its units.
package cnmp_host_cp_pkg;

  import cnmp_pkg::*;

  // QUEUES
  localparam int CP_QUEUE_DEPTH = 4;  // splitter entries
  localparam int CP_QUEUE_COUNT_W = 3;
  localparam int CP_PKT_DEPTH = 2;  // closed packets per rank
  localparam int CP_CHUNK_DEPTH = 16;  // chunk buffer, one place per chunk read in flight
  localparam int CP_PLACE_W = 5;
  localparam int CP_RD_COUNT_W = 4;  // reads in flight per rank, 0 to 8
  localparam int CP_DROP_DEPTH = 4;  // reports of dropped bag openings

  // LINK START
  // After its own reset the port waits for a quiet response channel before it sends reset rank,
  // because reads issued before the reset can still be on their way back.
  localparam int CP_DRAIN_CYCLES = 2 * PKT_RD_LATENCY_MAX;
  localparam int CP_DRAIN_W = 7;
  localparam int CP_RSP_HDR_USED = 60;  // rsp_hdr_t bits below the reserved field
  // A status read shows reset rank only when issued this many cycles after it.
  localparam int CP_TAG_SETTLE = 8;
  localparam int CP_TAG_SETTLE_W = 4;

  // TIMEOUT
  // Slot timers count ticks of 2^k cycles, with k chosen from TIMEOUT so that its tick count
  // stays within 16.
  localparam int CP_TIMER_W = 5;
  localparam int CP_TIMER_STEPS_LOG2 = 3;

  // A read unanswered this long was lost to a rank reset, so the link starts again.
  localparam int CP_RSP_TIMEOUT = 256;
  localparam int CP_RSP_AGE_W = 8;

  typedef enum logic [2:0] {
    LINK_DRAIN = 3'd0,  // discard responses of reads from before the reset
    LINK_OFF   = 3'd1,  // rank not populated
    LINK_RESET = 3'd2,  // reset rank due
    LINK_WAIT  = 3'd3,  // polling for a clean status
    LINK_UP    = 3'd4
  } link_state_e;

  typedef enum logic [2:0] {
    SLOT_FREE    = 3'd0,
    SLOT_OPEN    = 3'd1,  // first packet packed, last packet not sent
    SLOT_ENDED   = 3'd2,  // last packet sent, waiting for completion
    SLOT_READY   = 3'd3,  // complete, waiting for the read sequencer
    SLOT_READING = 3'd4,  // chunk reads issued
    SLOT_FENCED  = 3'd5   // aborted, responses discarded until status shows the slot free
  } slot_state_e;

  typedef struct packed {
    logic [TENANT_W-1:0] tenant;
    logic [MSLOT_W-1:0] merge_slot;
    logic [GEN_W-1:0] gen;
    logic [TABLE_W-1:0] table_id;
    logic det;
  } slot_tag_t;

  typedef struct packed {
    logic [TENANT_W-1:0] tenant;
    logic [MSLOT_W-1:0] merge_slot;
    logic [GEN_W-1:0] gen;
  } abort_tag_t;

  typedef struct packed {
    pkt_hdr_t hdr;
    logic [PAYLOAD_W-1:0] payload;
  } packet_t;

  // Chunk buffer word: the reserved header bits are rebuilt as zero.
  typedef struct packed {
    logic rank;
    logic [CP_RSP_HDR_USED-1:0] hdr;
    logic [PAYLOAD_W-1:0] payload;
  } chunk_entry_t;

endpackage
