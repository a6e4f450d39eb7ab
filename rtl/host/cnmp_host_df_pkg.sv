// Sizes and records shared by the descriptor fetch units.
package cnmp_host_df_pkg;

  import cnmp_pkg::*;

  // SIZES
  localparam int DF_IDS = AXI_RD_OUTSTANDING;
  localparam int DF_ID_W = 5;
  localparam int DF_ROWS = 256;  // 64-byte lines per prefetch bank
  localparam int DF_ROW_W = 8;
  localparam int DF_CNT_W = 9;  // lines of a ring, 0 to 256
  localparam int DF_BEATS_MAX = 64;
  localparam int DF_BEATS_W = 7;
  localparam int DF_LINE_W = AXI_ADDR_W - 6;  // 64-byte line address
  localparam int DF_PF_LINES_W = 9;  // PREFETCH base and size
  localparam int DF_PF_LINES = 512;
  localparam int DF_PF_MIN_LINES = 4;  // smallest region that holds every ring
  localparam int DF_BATCH_LINES = 8;  // smallest read while the ring is nearly full
  localparam int DF_QUEUE_DEPTH = 3;
  localparam int DF_QCNT_W = 2;
  localparam int DF_OUT_W = 6;  // reads outstanding per tenant, 0 to 32
  localparam int DF_STREAMS = 3;
  localparam int DF_WORDS = 16;  // 32-bit words per line
  localparam int DF_WORD_W = 4;
  localparam int DF_ITEM_PAIRS = 4;

  // Prefetch banks: bank 0 holds index lines, bank 1 offset and weight lines.
  localparam int DF_BANK_IDX = 0;
  localparam int DF_BANK_OW = 1;

  typedef enum logic [1:0] {
    STREAM_OFF  = 2'd0,
    STREAM_IDX  = 2'd1,
    STREAM_WGT  = 2'd2,
    STREAM_DESC = 2'd3
  } df_stream_e;

  // Checked descriptor, held until its ITEM_END.
  typedef struct packed {
    logic refused;  // malformed, ITEM_DESC carries the error
    logic axi_error;  // the descriptor read failed
    op_e op;
    fmt_e fmt;
    logic det;
    logic [TABLE_W-1:0] table_id;
    logic [DIM_W-1:0] dim;
    logic [15:0] tag;
    logic [31:0] bags;
    logic [31:0] desc_index;
    logic [AXI_ADDR_W-1:0] idx_ptr;
    logic [AXI_ADDR_W-1:0] off_ptr;
    logic [AXI_ADDR_W-1:0] wgt_ptr;
    logic [AXI_ADDR_W-1:0] out_ptr;
  } df_desc_t;

  // Rows [lo, hi] of one bank.
  typedef struct packed {
    logic [DF_ROW_W-1:0] lo;
    logic [DF_ROW_W-1:0] hi;
    logic [DF_CNT_W-1:0] size;
  } df_ring_t;

  // One read request of a tenant, with the place its data lands in.
  typedef struct packed {
    logic valid;
    df_stream_e stream;
    logic slot;  // descriptor slot of a descriptor read
    logic [DF_LINE_W-1:0] line;
    logic [DF_BEATS_W-1:0] beats;  // 1 to 64
    logic [DF_ROW_W-1:0] row;  // row of the first beat
    df_ring_t ring;
    logic [DF_WORD_W-1:0] last_word;  // offsets: word of the last entry in the last beat
  } df_rd_req_t;

  // Lines that became readable in order, from the read return.
  typedef struct packed {
    logic valid;
    logic [TENANT_W-1:0] tenant;
    df_stream_e stream;
    logic [DF_BEATS_W-1:0] count;
    logic error;  // the stream holds an error at its in-order end
    logic frontier_valid;
    logic [OFFSET_W-1:0] frontier;  // offsets: last entry value now readable
    logic retire;  // a read of the stream has finished
  } df_fill_t;

  // Item queue entry, the info record shares the payload with indices and weights.
  typedef struct packed {
    item_kind_e kind;
    logic error;
    cause_e cause;
    logic [2:0] count;
    logic last;
    logic [2*DF_ITEM_PAIRS*32-1:0] payload;
  } df_item_t;

endpackage
