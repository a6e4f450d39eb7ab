// Shared widths, codes and packed structs of both variants.
package cnmp_pkg;

  // GLOBAL SIZES
  localparam int NUM_TENANTS = 16;
  localparam int TENANT_W = 4;
  localparam int NUM_CHANNELS = 12;
  localparam int RANKS_PER_CHANNEL = 2;
  localparam int NUM_DEST = 24;
  localparam int DEST_W = 5;
  localparam int CHANNEL_W = 4;
  localparam int MERGE_SLOTS = 256;
  localparam int MSLOT_W = 8;
  localparam int GEN_W = 4;
  localparam int RANK_SLOTS = 32;
  localparam int RSLOT_W = 5;
  localparam int NUM_TABLES = 64;
  localparam int TABLE_W = 6;
  localparam int PATTERN_ENTRIES = 256;
  localparam int PATTERN_W = 8;

  // ROWS AND VECTORS
  localparam int FP32_W = 32;
  localparam int DIM_W = 9;  // 16 to 256, a multiple of 16
  localparam int MAX_DIM = 256;
  localparam int CHUNK_FP32 = 16;  // FP32 per 64-byte chunk
  localparam int CHUNK_W = 4;  // chunk index within a vector
  localparam int ROW_BURSTS_W = 5;  // 1 to 16 bursts of 64 bytes
  localparam int BURST_IDX_W = 4;
  localparam int LROW_W = 32;
  localparam int INDEX_W = 32;
  localparam int OFFSET_W = 32;
  localparam int BAG_LEN_W = 16;
  localparam int BAG_LEN_MAX = 65535;
  localparam int LANES = 32;

  // PACKETS
  localparam int PAYLOAD_W = 512;
  localparam int HDR_W = 128;
  localparam int WEIGHTED_ENTRIES = 8;
  localparam int PLAIN_ENTRIES = 16;
  localparam int COUNT_W = 5;
  localparam int CREDIT_W = 8;
  localparam int EPOCH_W = 8;
  localparam int CAUSE_W = 4;
  localparam int WEIGHT_W = 4;
  localparam int QUOTA_W = 6;
  localparam int REG_ADDR_W = 16;
  localparam int REG_DATA_W = 32;
  localparam int TERM_COUNT_W = 7;  // up to 64 deterministic terms per slot
  localparam int TERM_SEQ_W = 16;
  localparam int PKT_RD_OUTSTANDING = 8;  // reads per rank in flight
  localparam int PKT_RD_LATENCY_MAX = 32;

  // RANK MEMORIES
  localparam int MBX_ENTRIES = 128;
  localparam int MBX_IDX_W = 7;
  localparam int MBX_DEPTH_W = 8;
  localparam int RB_ENTRIES = 128;  // return buffer, one 64-byte burst each
  localparam int RB_IDX_W = 7;
  localparam int RQ_ENTRIES = 48;
  localparam int RQ_COUNT_W = 6;
  localparam int ACC_COPIES = 4;
  localparam int COPY_W = 2;
  localparam int ACC_WORD_W = 1024;  // 32 FP32 per accumulator word
  localparam int ACC_WORDS_PER_COPY = 8;  // 256 FP32
  localparam int ACC_BANK_DEPTH = 256;
  localparam int ACC_RD_LATENCY = 3;  // accumulator read for the result unit

  // Bank of copy c of word w of slot s, at address s*8 + w in every bank. The copies of one
  // address fill the four banks, rotated by (w + s) mod 4.
  function automatic logic [COPY_W-1:0] acc_bank(input logic [COPY_W-1:0] copy,
                                                 input logic [COPY_W-1:0] word_low,
                                                 input logic [COPY_W-1:0] slot_low);
    return copy + word_low + slot_low;
  endfunction

  // DRAM
  localparam int NUM_SUBCH = 2;
  localparam int BG_W = 3;
  localparam int BANK_W = 2;
  localparam int BANKS_PER_SUBCH = 32;
  localparam int DRAM_ROW_W = 16;
  localparam int DRAM_COL_W = 5;  // burst column within a page
  localparam int BURST_ADDR_W = 27;  // 64-byte units within a rank
  localparam int BEAT_DATA_W = 32;
  localparam int BEAT_W = 40;  // {1'b0, check[6:0], data[31:0]}
  localparam int BEATS_PER_CYCLE = 8;
  localparam int DRAM_DATA_W = BEAT_W * BEATS_PER_CYCLE;
  localparam int BURST_CYCLES = 2;
  localparam int TIMING_W = 8;
  localparam int DRAM_RL_MAX = 40;  // device read latency bound in cycles

  // HOST
  localparam int AXI_DATA_W = 512;
  localparam int AXI_ADDR_W = 64;
  localparam int AXI_ID_W = 6;
  localparam int AXI_RD_OUTSTANDING = 32;
  localparam int DB_DATA_W = 32;
  localparam int DB_ADDR_W = 16;
  localparam int APB_ADDR_W = 16;
  localparam int APB_DATA_W = 32;
  localparam int DESC_W = 512;
  localparam int CPL_W = 512;

  // CODES
  typedef enum logic [3:0] {
    OP_SUM  = 4'd0,
    OP_WSUM = 4'd1,
    OP_MEAN = 4'd2
  } op_e;

  typedef enum logic [3:0] {
    FMT_FP32 = 4'd0,
    FMT_FP16 = 4'd1,
    FMT_BF16 = 4'd2,
    FMT_INT8 = 4'd3,
    FMT_INT4 = 4'd4
  } fmt_e;

  typedef enum logic [3:0] {
    PKT_NONE         = 4'd0,
    PKT_INSTR        = 4'd1,
    PKT_REG_WR       = 4'd2,
    PKT_REG_RD       = 4'd3,
    PKT_ABORT_SLOT   = 4'd4,
    PKT_ABORT_TENANT = 4'd5,
    PKT_RESET_RANK   = 4'd6
  } pkt_type_e;

  typedef enum logic [1:0] {
    RD_STATUS = 2'd0,
    RD_CHUNK  = 2'd1
  } rd_kind_e;

  typedef enum logic [3:0] {
    RSP_NONE   = 4'd0,
    RSP_STATUS = 4'd1,
    RSP_CHUNK  = 4'd2,
    RSP_EMPTY  = 4'd3
  } rsp_type_e;

  typedef enum logic [CAUSE_W-1:0] {
    CAUSE_NONE     = 4'd0,
    CAUSE_BOUNDS   = 4'd1,
    CAUSE_OWNER    = 4'd2,
    CAUSE_ECC      = 4'd3,
    CAUSE_TIMEOUT  = 4'd4,
    CAUSE_AXI_RD   = 4'd5,
    CAUSE_AXI_WR   = 4'd6,
    CAUSE_OFFSETS  = 4'd7,
    CAUSE_BAG_LEN  = 4'd8,
    CAUSE_TEARDOWN = 4'd9,
    CAUSE_DESC     = 4'd10,
    CAUSE_PROTOCOL = 4'd11,
    CAUSE_LINK     = 4'd12,
    CAUSE_ABORT    = 4'd13
  } cause_e;

  typedef enum logic [2:0] {
    DRAM_NOP  = 3'd0,
    DRAM_ACT  = 3'd1,
    DRAM_RD   = 3'd2,
    DRAM_PRE  = 3'd3,
    DRAM_PREA = 3'd4
  } dram_op_e;

  // HOST TO RANK PACKET HEADER
  typedef struct packed {
    logic [HDR_W-97-1:0] reserved;
    logic [REG_DATA_W-1:0] reg_data;  // register write data
    logic [REG_ADDR_W-1:0] reg_addr;  // register write and read address
    logic [EPOCH_W-1:0] epoch;  // link tag of reset rank, never 0
    logic [COUNT_W-1:0] count;  // entries in the payload
    logic abort_bag;  // bag end that aborts the bag
    logic last;  // last packet of the bag at this rank
    logic first;  // first packet of the bag at this rank
    logic det;
    logic weighted;
    logic [TABLE_W-1:0] table_id;
    logic [GEN_W-1:0] gen;
    logic [MSLOT_W-1:0] merge_slot;
    logic [RSLOT_W-1:0] rank_slot;
    logic [TENANT_W-1:0] tenant;
    pkt_type_e pkt_type;
  } pkt_hdr_t;

  typedef struct packed {
    logic [FP32_W-1:0] weight;
    logic [LROW_W-1:0] local_row;
  } weighted_entry_t;

  typedef struct packed {
    rd_kind_e kind;
    logic [RSLOT_W-1:0] rank_slot;
    logic [CHUNK_W-1:0] chunk;
  } pkt_rd_req_t;

  // RANK TO HOST RESPONSE
  typedef struct packed {
    logic [HDR_W-60-1:0] reserved;
    logic [TERM_SEQ_W-1:0] term_seq;  // term number within the bag at this rank
    logic [CAUSE_W-1:0] cause;
    logic error;
    logic term;  // deterministic term rather than a folded partial
    logic [CHUNK_W-1:0] chunk;
    logic [RSLOT_W-1:0] rank_slot;
    logic [DEST_W-1:0] rank_id;
    logic [GEN_W-1:0] gen;
    logic [MSLOT_W-1:0] merge_slot;
    logic [TENANT_W-1:0] tenant;
    logic [2:0] pad;
    logic det;
    rsp_type_e rsp_type;
  } rsp_hdr_t;

  typedef struct packed {
    logic [RANK_SLOTS-1:0][TERM_COUNT_W-1:0] term_avail;  // slot s at [7s +: 7]
    logic [NUM_TENANTS-1:0][CREDIT_W-1:0] credits;  // cumulative popped packets
    logic [NUM_TENANTS-1:0] fifo_empty;
    logic [NUM_TENANTS-1:0] tenant_idle;
    logic [RANK_SLOTS-1:0] slot_free;
    logic [RANK_SLOTS-1:0] slot_complete;
    logic [REG_DATA_W-1:0] reg_rd_data;
    logic [REG_ADDR_W-1:0] reg_rd_addr;
    logic [7:0] reg_rd_seq;
    logic [EPOCH_W-1:0] epoch;  // link tag, 0 after a rank reset
  } status_t;

  // DRAM COMMAND PORT
  typedef struct packed {
    dram_op_e op;
    logic [BG_W-1:0] bg;
    logic [BANK_W-1:0] bank;
    logic [DRAM_ROW_W-1:0] row;
    logic [DRAM_COL_W-1:0] col;
  } dram_cmd_t;

  typedef struct packed {
    logic [TIMING_W-1:0] t_faw;
    logic [TIMING_W-1:0] t_rrd_l;
    logic [TIMING_W-1:0] t_rrd_s;
    logic [TIMING_W-1:0] t_ccd_l;
    logic [TIMING_W-1:0] t_ccd_s;
    logic [TIMING_W-1:0] t_rc;
    logic [TIMING_W-1:0] t_ras;
    logic [TIMING_W-1:0] t_rp;
    logic [TIMING_W-1:0] t_rcd;
  } dram_timing_t;

  localparam dram_timing_t DEFAULT_TIMING = '{
      t_faw: 8'd10,
      t_rrd_l: 8'd3,
      t_rrd_s: 8'd2,
      t_ccd_l: 8'd3,
      t_ccd_s: 8'd2,
      t_rc: 8'd27,
      t_ras: 8'd18,
      t_rp: 8'd9,
      t_rcd: 8'd9
  };

  // RANK CONFIGURATION
  typedef struct packed {
    logic valid;
    logic [TENANT_W-1:0] owner;
    fmt_e fmt;
    logic [DIM_W-1:0] dim;
    logic [ROW_BURSTS_W-1:0] row_bursts;
    logic [BURST_ADDR_W-1:0] base;
    logic [LROW_W-1:0] rows;
  } rank_table_t;

  typedef struct packed {
    logic [WEIGHT_W-1:0] weight;
    logic [QUOTA_W-1:0] slot_quota;
    logic [MBX_IDX_W-1:0] mbx_base;
    logic [MBX_DEPTH_W-1:0] mbx_depth;
  } rank_tenant_cfg_t;

  typedef struct packed {
    logic [DEST_W-1:0] rank_id;
    logic [2:0] col_bits;  // burst column bits per page, 1 to 5
    dram_timing_t timing;
  } rank_cfg_t;

  // RANK INTERNAL: DECODER TO ADDRESS GENERATOR
  typedef struct packed {
    logic [TENANT_W-1:0] tenant;
    logic [RSLOT_W-1:0] rank_slot;
    logic [TABLE_W-1:0] table_id;
    logic [LROW_W-1:0] local_row;
    logic [FP32_W-1:0] weight;
    logic weighted;
    logic det;
    logic [COPY_W-1:0] copy;  // row count of the bag modulo four
    logic end_mark;  // last row of the bag at this rank
    logic marker;  // end-only packet, no row to read
    logic abort_bag;  // abort-marked bag end
    logic abort_end;  // end marker of a slot aborted by a control packet
  } row_req_t;

  // Reserved by the scheduler when it picks a row, returned where unused.
  typedef struct packed {
    logic [ROW_BURSTS_W-1:0] rq_cost;  // bursts, reserved in both read queues
    logic [ROW_BURSTS_W-1:0] rb_cost;  // return buffer entries
  } row_cost_t;

  typedef struct packed {
    logic [ROW_BURSTS_W-1:0] rq0;
    logic [ROW_BURSTS_W-1:0] rq1;
    logic [ROW_BURSTS_W-1:0] rb;
  } credit_ret_t;

  // RANK INTERNAL: ADDRESS GENERATOR TO READ QUEUES AND RETURN BUFFER
  typedef struct packed {
    logic [BG_W-1:0] bg;
    logic [BANK_W-1:0] bank;
    logic [DRAM_ROW_W-1:0] row;
    logic [DRAM_COL_W-1:0] col;
    logic [RB_IDX_W-1:0] rb_idx;
    logic [RSLOT_W-1:0] rank_slot;  // dropped unread when the slot is aborted
  } rq_req_t;

  typedef struct packed {
    logic [TENANT_W-1:0] tenant;
    logic [RSLOT_W-1:0] rank_slot;
    logic [COPY_W-1:0] copy;
    fmt_e fmt;
    logic [DIM_W-1:0] dim;
    logic [ROW_BURSTS_W-1:0] row_bursts;
    logic [BURST_IDX_W-1:0] burst_idx;  // burst within the row
    logic [FP32_W-1:0] weight;
    logic weighted;
    logic det;
    logic end_mark;  // last allocation of the bag at this rank
    logic marker;  // no DRAM data (poison or end-only)
    logic poison;
    logic [CAUSE_W-1:0] cause;
    logic param_burst;  // holds the scale and bias of an INT row
    logic [RB_IDX_W-1:0] param_idx;  // entry of the row's parameter burst
    logic subch;  // subchannel the burst is read from
  } rb_meta_t;

  // RANK INTERNAL: READ RETURN TO REDUCTION
  typedef struct packed {
    rb_meta_t meta;
    logic [FP32_W-1:0] scale;  // INT rows, as FP32
    logic [FP32_W-1:0] bias;
    logic [PAYLOAD_W-1:0] data;
  } rr_burst_t;

  // RANK INTERNAL: SLOT STATE
  typedef struct packed {
    logic active;
    logic [TENANT_W-1:0] tenant;
    logic [MSLOT_W-1:0] merge_slot;
    logic [GEN_W-1:0] gen;
    logic det;
    logic aborted;
  } slot_state_t;

  // HOST DESCRIPTOR AND COMPLETION
  typedef struct packed {
    logic [127:0] reserved_hi;
    logic [AXI_ADDR_W-1:0] out_ptr;
    logic [AXI_ADDR_W-1:0] wgt_ptr;
    logic [AXI_ADDR_W-1:0] off_ptr;
    logic [AXI_ADDR_W-1:0] idx_ptr;
    logic [31:0] reserved_q1;
    logic [31:0] bags;
    logic [15:0] tag;
    logic [15:0] dim;
    logic [9:0] reserved_q0;
    logic [TABLE_W-1:0] table_id;
    logic [6:0] flags_reserved;
    logic det;
    fmt_e fmt;
    op_e op;
  } desc_t;

  typedef enum logic [3:0] {
    CPL_OK      = 4'd0,
    CPL_ABORTED = 4'd1,  // some bags aborted
    CPL_DESC    = 4'd2,  // descriptor refused, no bag dispatched
    CPL_AXI     = 4'd3   // AXI read error, bags after it not dispatched
  } cpl_status_e;

  typedef struct packed {
    logic phase;  // flips on every pass of the completion ring
    logic [382:0] reserved_hi;
    logic [31:0] bags_aborted;
    logic [31:0] bags_written;
    logic [31:0] desc_index;  // submission ring position of the descriptor
    logic [7:0] reserved_lo;
    logic [CAUSE_W-1:0] first_cause;
    cpl_status_e status;
    logic [15:0] tag;
  } cpl_t;

  // HOST CHANNEL PORT
  typedef struct packed {
    logic rank;  // rank within the channel
    logic write;  // packet write, else read request
    pkt_hdr_t hdr;
    logic [PAYLOAD_W-1:0] payload;
    pkt_rd_req_t rd_req;
  } chan_req_t;

  typedef struct packed {
    logic rank;
    rsp_hdr_t hdr;
    logic [PAYLOAD_W-1:0] payload;
  } chan_rsp_t;

  // HOST INTERLEAVE
  typedef struct packed {
    logic valid;
    logic [3:0] channel;
    logic rank;
    logic [7:0] ordinal;
    logic [8:0] count;  // entries of the region owned by this destination
  } pattern_entry_t;

  typedef struct packed {
    logic valid;
    logic [TENANT_W-1:0] owner;
    fmt_e fmt;
    logic [DIM_W-1:0] dim;
    logic [PATTERN_W-1:0] pattern_base;
    logic [3:0] pattern_log2;  // region of 2^k entries, k from 0 to 8
  } host_table_t;

  // HOST CONFIGURATION
  typedef struct packed {
    logic enable;
    logic [15:0] poll_interval;
    logic [31:0] timeout;
    logic [NUM_CHANNELS-1:0] channel_mask;
    logic [NUM_CHANNELS-1:0] second_rank_mask;
  } host_cfg_t;

  typedef struct packed {
    logic enable;
    logic teardown;
    logic [WEIGHT_W-1:0] weight;
    logic [8:0] merge_quota;
    logic [QUOTA_W-1:0] rank_quota;
    logic [CREDIT_W-1:0] mbx_credits;
    logic [8:0] pf_base;  // 64-byte lines of the prefetch buffer
    logic [8:0] pf_size;
    logic [5:0] axi_rd_cap;
    logic [AXI_ADDR_W-1:0] sq_base;
    logic [4:0] sq_log2;
    logic [AXI_ADDR_W-1:0] cq_base;
    logic [4:0] cq_log2;
    logic [31:0] cq_head;
  } host_tenant_cfg_t;

  // HOST INTERNAL: DESCRIPTOR FETCH TO SPLITTER
  typedef enum logic [1:0] {
    ITEM_DESC = 2'd0,  // descriptor accepted or refused
    ITEM_BAG  = 2'd1,  // bag start
    ITEM_IDX  = 2'd2,  // up to four indices of the open bag
    ITEM_END  = 2'd3   // descriptor fully dispatched
  } item_kind_e;

  typedef struct packed {
    logic [23:0] pad;
    logic [AXI_ADDR_W-1:0] out_ptr;
    logic [31:0] bags;
    logic [31:0] desc_index;
    logic [15:0] tag;
    logic [DIM_W-1:0] dim;
    logic [TABLE_W-1:0] table_id;
    logic det;
    fmt_e fmt;
    op_e op;
  } desc_info_t;

  typedef struct packed {
    logic [192-32-17-1:0] pad;
    logic [16:0] length;  // offset difference, past 65,535 the bag aborts
    logic [31:0] number;  // bag number within the descriptor
  } bag_info_t;

  typedef struct packed {
    item_kind_e kind;
    logic error;  // refused descriptor, bad bag, or AXI read error
    cause_e cause;
    logic [2:0] count;  // ITEM_IDX pairs, 1 to 4
    logic last;  // ITEM_IDX holds the bag's last index
    logic [3:0][INDEX_W-1:0] index;
    logic [3:0][FP32_W-1:0] weight;
    logic [191:0] info;  // desc_info_t or bag_info_t
  } host_item_t;

  // HOST INTERNAL: SPLITTER TO CHANNEL PORTS
  typedef enum logic [1:0] {
    ENTRY_ROW   = 2'd0,  // one index entry
    ENTRY_END   = 2'd1,  // end-only packet of a bag
    ENTRY_CLOSE = 2'd2   // close the open packet of the rank, sent short
  } entry_kind_e;

  typedef struct packed {
    entry_kind_e kind;
    logic rank;
    logic [TENANT_W-1:0] tenant;
    logic [RSLOT_W-1:0] rank_slot;
    logic [MSLOT_W-1:0] merge_slot;
    logic [GEN_W-1:0] gen;
    logic [TABLE_W-1:0] table_id;
    logic weighted;
    logic det;
    logic pkt_first;  // opens a packet, its credit already reserved
    logic pkt_last;  // closes the packet after this entry
    logic bag_first;  // first packet of the bag at this rank
    logic bag_last;  // the packet closed here is the bag's last at this rank
    logic abort_bag;
    logic [LROW_W-1:0] local_row;
    logic [FP32_W-1:0] weight;
  } host_entry_t;

  // HOST INTERNAL: SPLITTER TO MERGE
  typedef struct packed {
    logic [TENANT_W-1:0] tenant;
    logic [MSLOT_W-1:0] merge_slot;
    logic [GEN_W-1:0] gen;
    logic desc_slot;  // which of the tenant's two descriptors in progress
    logic [31:0] bag;
    logic [BAG_LEN_W-1:0] length;
    op_e op;
    logic det;
    logic [DIM_W-1:0] dim;
    logic [AXI_ADDR_W-1:0] out_addr;  // out_ptr + 4*bag*dim
  } bag_start_t;

  typedef struct packed {
    logic [MSLOT_W-1:0] merge_slot;
    logic [NUM_DEST-1:0] sources;  // destinations that hold a partial
    logic empty;
    logic abort_bag;
    cause_e cause;
    logic dest_valid;
    logic [DEST_W-1:0] dest;  // rank whose link loss aborted the bag
  } bag_end_t;

  typedef struct packed {
    logic [TENANT_W-1:0] tenant;
    logic desc_slot;
    logic [15:0] tag;
    logic [31:0] desc_index;
    logic [31:0] bags;  // bags dispatched, counted at ITEM_END
    logic [31:0] total;  // bags named by the descriptor
    cpl_status_e status;
    cause_e cause;
  } desc_track_t;

  // HOST INTERNAL: CHANNEL PORTS TO MERGE
  typedef struct packed {
    logic [DEST_W-1:0] source;  // 2*channel + rank
    rsp_hdr_t hdr;
    logic [PAYLOAD_W-1:0] payload;
  } host_chunk_t;

  typedef struct packed {
    logic [TENANT_W-1:0] tenant;
    logic [MSLOT_W-1:0] merge_slot;
    logic [GEN_W-1:0] gen;
    logic [DEST_W-1:0] source;
    cause_e cause;
  } host_abort_report_t;

  typedef struct packed {
    logic [TENANT_W-1:0] tenant;
    logic [MSLOT_W-1:0] merge_slot;
    logic [GEN_W-1:0] gen;
    logic [NUM_DEST-1:0] sources;  // unread sources to fence
  } host_abort_t;

  typedef struct packed {
    logic [TENANT_W-1:0] tenant;
    cause_e cause;
    logic [MSLOT_W-1:0] merge_slot;
    logic [15:0] bag;
    logic bag_valid;  // merge slot and bag name an aborted bag
    logic desc_valid;
    logic desc_slot;  // the merge names the descriptor by its slot
    logic [31:0] desc_index;  // the descriptor fetch gives the ring position
    logic dest_valid;
    logic [DEST_W-1:0] dest;  // rank that reported or flagged the error
  } host_err_t;

endpackage
