// ============================================================================
// agl_pkg.sv : bridge-wide widths, indices and internal records
// ============================================================================

package agl_pkg;

  // ==========================================================================
  // Widths
  // ==========================================================================
  // Index fields are sized for the default (largest) build. A smaller build
  // keeps the field widths and leaves the upper index bits at zero.

  localparam int unsigned ADDR_WIDTH        = 48;
  localparam int unsigned ID_WIDTH          = 8;
  localparam int unsigned DATA_WIDTH        = 512;
  localparam int unsigned STRB_WIDTH        = DATA_WIDTH / 8;
  localparam int unsigned LINE_BYTES        = 64;
  localparam int unsigned LINE_OFFSET_WIDTH = 6;
  localparam int unsigned LINE_ADDR_WIDTH   = ADDR_WIDTH - LINE_OFFSET_WIDTH;
  localparam int unsigned NODE_WIDTH        = 8;

  localparam int unsigned MAX_WR_TRACKERS   = 128;
  localparam int unsigned MAX_RD_TRACKERS   = 128;
  localparam int unsigned MAX_LINE_RECORDS  = 256;
  localparam int unsigned MAX_B_SLOTS       = 256;
  localparam int unsigned MAX_AR_QUEUE      = 128;

  localparam int unsigned WR_TRK_WIDTH      = $clog2(MAX_WR_TRACKERS);
  localparam int unsigned RD_TRK_WIDTH      = $clog2(MAX_RD_TRACKERS);
  localparam int unsigned REC_WIDTH         = $clog2(MAX_LINE_RECORDS);
  localparam int unsigned BSLOT_WIDTH       = $clog2(MAX_B_SLOTS);

  // Strict sequence numbers and acceptance ages are compared modulo 2^16.
  // In-flight spans stay far below 2^15, so the signed difference decides.
  localparam int unsigned SEQ_WIDTH         = 16;
  localparam int unsigned AGE_WIDTH         = 16;

  localparam int unsigned RX_CREDITS        = 8;
  localparam int unsigned CREDIT_WIDTH      = 5;
  localparam int unsigned RETRY_CNT_WIDTH   = 4;

  // AR queue RAM word
  localparam int unsigned ARQ_WORD_WIDTH    = 128;

  // ==========================================================================
  // Scalar types
  // ==========================================================================

  typedef logic [ADDR_WIDTH-1:0]      axi_addr_t;
  typedef logic [ID_WIDTH-1:0]        axi_id_t;
  typedef logic [DATA_WIDTH-1:0]      line_data_t;
  typedef logic [STRB_WIDTH-1:0]      line_mask_t;
  typedef logic [LINE_ADDR_WIDTH-1:0] line_addr_t;
  typedef logic [NODE_WIDTH-1:0]      node_id_t;
  typedef logic [WR_TRK_WIDTH-1:0]    wr_trk_t;
  typedef logic [RD_TRK_WIDTH-1:0]    rd_trk_t;
  typedef logic [REC_WIDTH-1:0]       rec_idx_t;
  typedef logic [BSLOT_WIDTH-1:0]     bslot_t;
  typedef logic [SEQ_WIDTH-1:0]       seq_t;
  typedef logic [AGE_WIDTH-1:0]       age_t;
  typedef logic [CREDIT_WIDTH-1:0]    credit_t;

  // ==========================================================================
  // AXI encodings
  // ==========================================================================

  typedef enum logic [1:0] {
    AXI_BURST_FIXED = 2'd0,
    AXI_BURST_INCR  = 2'd1,
    AXI_BURST_WRAP  = 2'd2,
    AXI_BURST_RSVD  = 2'd3
  } axi_burst_e;

  typedef enum logic [1:0] {
    AXI_RESP_OKAY   = 2'd0,
    AXI_RESP_EXOKAY = 2'd1,
    AXI_RESP_SLVERR = 2'd2,
    AXI_RESP_DECERR = 2'd3
  } axi_resp_e;

  // ==========================================================================
  // Acceptance stamps
  // ==========================================================================
  // strict_seq is the number of the youngest strict write transaction
  // accepted so far. age counts every accepted AW and orders retried
  // requests of reads and writes together.

  typedef struct packed {
    seq_t strict_seq;
    age_t age;
  } order_stamp_t;

  // ==========================================================================
  // Closed write line
  // ==========================================================================
  // Issued by the front end once per line, in AXI acceptance order.

  typedef struct packed {
    wr_trk_t    trk;
    rec_idx_t   rec;
    bslot_t     bslot;
    axi_id_t    id;
    line_addr_t addr;
    line_mask_t mask;
    logic       strict;
    logic       last;
    logic       rejected;
    seq_t       seq;
    age_t       age;
  } wr_line_t;

  // ==========================================================================
  // Unit-to-unit events
  // ==========================================================================

  // B completion counter decrement
  typedef struct packed {
    bslot_t bslot;
    logic   error;
  } bdone_t;

  // Grant seen by the ordering engine
  typedef struct packed {
    wr_trk_t trk;
    logic    merging;
  } trk_grant_t;

  // Merge finished, the tracker slot holds a full line
  typedef struct packed {
    wr_trk_t trk;
    logic    poison;
  } merge_done_t;

  // Commit or retirement leaving the ordering engine
  typedef struct packed {
    wr_trk_t trk;
    rec_idx_t rec;
    logic    forced;
    logic    no_traffic;
    logic    failed;
  } wr_retire_t;

  // Grant request queued towards REQ.W
  typedef enum logic [1:0] {
    WREQ_GRANT_FULL = 2'd0,
    WREQ_GRANT_PART = 2'd1,
    WREQ_CANCEL     = 2'd2
  } wreq_kind_e;

  typedef struct packed {
    wreq_kind_e kind;
    rec_idx_t   rec;
    line_addr_t addr;
    age_t       age;
    logic       credited;
  } wreq_t;

  // Read request queued towards REQ.R
  typedef struct packed {
    rd_trk_t    trk;
    line_addr_t addr;
    age_t       age;
    logic       credited;
  } rreq_t;

  // Containment window, kept by the ordering engine. It describes the
  // latest window only, and epoch toggles at every clear that closes one,
  // which is how the read gate sees the clear.
  typedef struct packed {
    logic open;
    logic closed;
    logic epoch;
    seq_t first_seq;
    seq_t last_seq;
  } contain_t;

  // ==========================================================================
  // Helpers
  // ==========================================================================

  // a is at or after b, modulo 2^SEQ_WIDTH
  function automatic logic seq_ge(seq_t a, seq_t b);
    seq_t diff;
    diff = a - b;
    return ~diff[SEQ_WIDTH-1];
  endfunction

  function automatic logic age_lt(age_t a, age_t b);
    age_t diff;
    diff = a - b;
    return diff[AGE_WIDTH-1];
  endfunction

endpackage
