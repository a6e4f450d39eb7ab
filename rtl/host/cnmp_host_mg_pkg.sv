// Merge reducer sizes and the records passed between its units.
package cnmp_host_mg_pkg;

  import cnmp_pkg::*;

  // SLOT MEMORY
  localparam int MG_BANKS = 16;
  localparam int MG_BANK_W = 4;
  localparam int MG_LANES = 4;  // chunks taken per cycle
  localparam int MG_LANE_W = 2;
  localparam int MG_PORTS_PER_LANE = NUM_CHANNELS / MG_LANES;

  // PIPELINE
  // A lane reads its bank in s1, sees the word in s2, registers the adder operands in s3 and
  // writes the sum back in s6. Stages s1 to s5 hold addresses whose write is still due, and a
  // sum in s6 is forwarded to a lane of the same address in s2 or s3.
  localparam int MG_ADD_LATENCY = 3;
  localparam int MG_BUSY_STAGES = 4;  // s2 to s5, kept by the add unit
  localparam int MG_WAIT_STAGES = 1;  // s2, with s1 the stages a same-address chunk waits for
  localparam int MG_FWD_STAGE = 5;  // compared one cycle before its sum is forwarded
  localparam int MG_DIV_LATENCY = 11;
  localparam int MG_W_DEPTH = 16;  // write data beats buffered
  localparam int MG_B_DEPTH = 16;  // write bursts awaiting B
  localparam int MG_OUT_W = AXI_ADDR_W - 6;  // output address in 64-byte lines

  localparam logic [FP32_W-1:0] MG_NEG_ZERO = 32'h8000_0000;
  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [2:0] AXI_SIZE_64B = 3'd6;

  // DETERMINISTIC ORDER
  localparam int MG_TRACE_DEPTH = 1024;  // entries per tenant
  localparam int MG_TRACE_POS_W = 11;  // twice the depth, so that full is told from empty
  localparam int MG_DET_BAGS = 8;  // bag contexts per tenant
  localparam int MG_DET_BAG_W = 3;

  typedef struct packed {
    logic [RSLOT_W-1:0] rank_slot;
    logic [DEST_W-1:0]  dest;
  } mg_trace_entry_t;

  // SLOT PHASES
  typedef enum logic [2:0] {
    PH_IDLE  = 3'd0,  // on the free list or offered
    PH_OPEN  = 3'd1,  // bag started, sources not yet known
    PH_WAIT  = 3'd2,  // collecting chunks
    PH_WRITE = 3'd3,  // taken by the writer
    PH_ABORT = 3'd4,  // abort requested
    PH_FENCE = 3'd5   // abort sent, waiting for acknowledgments
  } mg_phase_e;

  // SLOT RECORDS
  typedef struct packed {
    logic [TENANT_W-1:0] tenant;
    logic desc_slot;
    logic det;
    op_e op;
    logic [BAG_LEN_W-1:0] length;
    logic [15:0] bag;  // low bits of the bag number, for the error log
    logic [CHUNK_W-1:0] last_chunk;  // dim/16 - 1
    logic [MG_OUT_W-1:0] out_line;
  } mg_slot_info_t;

  typedef struct packed {
    host_chunk_t chunk;
    logic [MG_BANK_W-1:0] bank;
  } mg_lane_t;

  // SLOT TABLE
  localparam int MG_GROUP_SLOTS = (MERGE_SLOTS < 16) ? MERGE_SLOTS : 16;  // slots per group
  localparam int MG_GROUPS = MERGE_SLOTS / MG_GROUP_SLOTS;

  // SLOT LOOKUPS
  // Lane and report fields are sent to every slot, which checks its own tag.
  typedef struct packed {
    logic check;  // valid chunk response from a known source
    logic [DEST_W-1:0] source;
    logic [TENANT_W-1:0] tenant;
    logic [GEN_W-1:0] gen;
    logic term;
    logic [CHUNK_W-1:0] chunk;
    logic [CHUNK_W-1:0] term_seq;  // low bits of the term number
    logic det_match;
    logic error;
    cause_e cause;
  } mg_slot_lane_t;

  typedef struct packed {
    logic check;  // report held and from a known source
    logic [DEST_W-1:0] source;
    logic [TENANT_W-1:0] tenant;
    logic [GEN_W-1:0] gen;
    cause_e cause;
  } mg_slot_report_t;

  // Input buffer word: the chunk header fields that the merge reads, the rest rebuilt as zero
  typedef struct packed {
    logic [DEST_W-1:0] source;
    logic [TERM_SEQ_W-1:0] term_seq;
    logic [CAUSE_W-1:0] cause;
    logic error;
    logic term;
    logic [CHUNK_W-1:0] chunk;
    logic [GEN_W-1:0] gen;
    logic [MSLOT_W-1:0] merge_slot;
    logic [TENANT_W-1:0] tenant;
    rsp_type_e rsp_type;
    logic [PAYLOAD_W-1:0] payload;
  } mg_in_entry_t;

  function automatic mg_in_entry_t mg_in_keep(host_chunk_t chunk);
    return
    '{
        source: chunk.source,
        term_seq: chunk.hdr.term_seq,
        cause: chunk.hdr.cause,
        error: chunk.hdr.error,
        term: chunk.hdr.term,
        chunk: chunk.hdr.chunk,
        gen: chunk.hdr.gen,
        merge_slot: chunk.hdr.merge_slot,
        tenant: chunk.hdr.tenant,
        rsp_type: chunk.hdr.rsp_type,
        payload: chunk.payload
    }
    ;
  endfunction

  function automatic host_chunk_t mg_in_chunk(mg_in_entry_t entry);
    host_chunk_t chunk;
    chunk = '0;
    chunk.source = entry.source;
    chunk.hdr.term_seq = entry.term_seq;
    chunk.hdr.cause = entry.cause;
    chunk.hdr.error = entry.error;
    chunk.hdr.term = entry.term;
    chunk.hdr.chunk = entry.chunk;
    chunk.hdr.gen = entry.gen;
    chunk.hdr.merge_slot = entry.merge_slot;
    chunk.hdr.tenant = entry.tenant;
    chunk.hdr.rsp_type = entry.rsp_type;
    chunk.payload = entry.payload;
    return chunk;
  endfunction

  typedef struct packed {
    logic [MSLOT_W-1:0] slot;
    logic [CHUNK_W-1:0] chunk;
  } mg_addr_t;

  typedef struct packed {
    mg_addr_t addr;
    logic [MG_BANK_W-1:0] bank;
  } mg_lane_ctl_t;

  // WRITER JOBS
  typedef struct packed {
    logic [MSLOT_W-1:0] slot;
    logic empty;  // no source, the vector is +0.0
    mg_slot_info_t info;
  } mg_job_t;

  typedef struct packed {
    logic [TENANT_W-1:0] tenant;
    logic [AXI_ADDR_W-1:0] addr;
    cpl_t entry;
  } mg_cpl_req_t;

  // ABORTS
  typedef struct packed {
    logic [MSLOT_W-1:0] slot;
    logic [GEN_W-1:0] gen;
    logic [NUM_DEST-1:0] unread;
    cause_e cause;
    logic dest_valid;
    logic [DEST_W-1:0] dest;  // rank that flagged or reported the cause
    mg_slot_info_t info;
  } mg_abort_info_t;

  // BAG RESULTS
  typedef struct packed {
    logic [TENANT_W-1:0] tenant;
    logic desc_slot;
    logic written;  // vector written with OKAY, otherwise aborted
    cause_e cause;
    logic dest_valid;
    logic [DEST_W-1:0] dest;
    logic [MSLOT_W-1:0] slot;
    logic [15:0] bag;
  } mg_bag_result_t;

endpackage
