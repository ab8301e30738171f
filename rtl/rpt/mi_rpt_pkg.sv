// =============================================================================
// mi_rpt_pkg.sv : report generator formats and queue entry
// =============================================================================

package mi_rpt_pkg;

  import mi_pkg::*;

  // ===========================================================================
  // Report frame
  // ===========================================================================
  localparam int RPT_FRAME_BYTES = 2 * BEAT_BYTES;
  localparam int RPT_LEN_W = $clog2(RPT_FRAME_BYTES + 1);
  localparam int RPT_TMPL_WORDS = 11;
  localparam int RPT_HDR_OFF = RPT_TMPL_BYTES;
  localparam int RPT_MD_OFF = RPT_HDR_OFF + RPT_HDR_BYTES;
  localparam int RPT_MD_BYTES = MD_MAX_WORDS * 4;

  // Template fields that the generator fills in
  localparam int IPV4_OFF = 14;
  localparam int IPV4_BYTES = 20;
  localparam int IPV4_WORDS = IPV4_BYTES / 2;
  localparam int IPV4_LEN_OFF = 16;
  localparam int IPV4_CSUM_OFF = 24;
  localparam int UDP_OFF = 34;
  localparam int UDP_LEN_OFF = 38;
  localparam int UDP_CSUM_OFF = 40;
  localparam int IP_FIELD_W = 16;
  localparam int CSUM_SUM_W = IP_FIELD_W + $clog2(IPV4_WORDS);

  typedef logic [RPT_FRAME_BYTES-1:0][7:0] rpt_frame_t;
  typedef logic [RPT_TMPL_WORDS-1:0][31:0] rpt_template_t;

  // ===========================================================================
  // Token buckets
  // ===========================================================================
  localparam int TOKEN_FRAC_W = 32;
  localparam int TOKEN_INT_W = 8;
  localparam int TOKEN_W = TOKEN_INT_W + TOKEN_FRAC_W;
  localparam int RATE_W = 32;
  localparam int DELTA_W = 16;
  localparam int GAIN_W = RATE_W + DELTA_W;

  // ===========================================================================
  // Report queue
  // ===========================================================================
  // Reasons a report carries. Bit 7 of a request is never raised.
  localparam int RPT_RSN_W = RSN_HYST_DOWN + 1;

  typedef struct packed {
    logic [RPT_CLONE_BYTES*8-1:0]  clone;
    logic [CLONE_BYTES_W-1:0]      clone_bytes;
    logic [MD_CNT_W-1:0]           md_words;
    logic [MD_MAX_WORDS-1:0][31:0] md;
    logic [RPT_RSN_W-1:0]          reasons;
    logic [COLL_W-1:0]             collector;
    logic [QID_W-1:0]              qid;
    logic [LEN_W-1:0]              frame_len;
    logic [31:0]                   seq;
    logic [31:0]                   node_id;
  } rpt_entry_t;

  // Bit slices of the report FIFO, each a block of under 60,000 cells in
  // the reduced layout
  localparam int RPT_FIFO_SLICES = 3;

  // Report stream beat
  typedef struct packed {
    logic [DATA_W-1:0] data;
    logic [KEEP_W-1:0] keep;
    logic              last;
    logic              sof;
    logic [COLL_W-1:0] collector;
  } rpt_beat_t;

endpackage
