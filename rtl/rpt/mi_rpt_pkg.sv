// =============================================================================
// mi_rpt_pkg.sv : report generator formats, queues and beats
// =============================================================================

package mi_rpt_pkg;

  import mi_pkg::*;

  // ===========================================================================
  // Report frame
  // ===========================================================================
  localparam int RPT_LEN_W = $clog2(RPT_MAX_BYTES + 1);
  localparam int RPT_TMPL_WORDS = 11;
  localparam int RPT_HDR_OFF = RPT_TMPL_BYTES;
  localparam int RPT_MD_OFF = RPT_HDR_OFF + RPT_HDR_BYTES;
  localparam int RPT_MD_BYTES = MD_MAX_WORDS * 4;
  localparam int RPT_HEAD_BYTES = RPT_MD_OFF + RPT_MD_BYTES;
  localparam int BEAT_SHIFT = $clog2(BEAT_BYTES);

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

  // Report header word 0
  localparam int HDR_VERSION_W = 4;
  localparam int HDR_CLONE_W = 11;

  typedef logic [RPT_TMPL_WORDS-1:0][31:0] rpt_template_t;
  typedef logic [RPT_HEAD_BYTES-1:0][7:0] rpt_head_t;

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
  // Request queue
  // ===========================================================================
  // Admitted requests waiting for the builder. A request that finds the
  // queue full is dropped as for a full FIFO.
  localparam int RPT_QUEUE_DEPTH = 8;

  typedef struct packed {
    logic [WIN_W-1:0]              clone;
    logic [CLONE_BYTES_W-1:0]      clone_bytes;
    logic [MD_CNT_W-1:0]           md_words;
    logic [MD_MAX_WORDS-1:0][31:0] md;
    logic [RSN_W-1:0]              reasons;
    logic [COLL_W-1:0]             collector;
    logic [QID_W-1:0]              qid;
    logic [LEN_W-1:0]              frame_len;
    logic [31:0]                   seq;
    logic [31:0]                   node_id;
    logic [RPT_LEN_W-1:0]          length;
    logic [RPT_BEATS_W-1:0]        last_beat;
    logic [RPT_BEATS_W-1:0]        frame_beats;
  } rpt_entry_t;

  // Bit slices of the request queue and the report FIFO, each a block of
  // under 60,000 cells in the reduced layout
  localparam int RPT_FIFO_SLICES = 3;

  // ===========================================================================
  // Clone beats
  // ===========================================================================
  // Requests whose clone beats are still due, admitted or dropped. The
  // deparser has at most a few such frames between its header result and
  // its output.
  localparam int RPT_TRACK_DEPTH = 8;
  localparam int RPT_TRACK_W = $clog2(RPT_TRACK_DEPTH);

  typedef struct packed {
    logic [RPT_BEATS_W-1:0] beats;
    logic                   admitted;
  } rpt_track_t;

  // ===========================================================================
  // Report beats
  // ===========================================================================
  // Beat as stored in the report FIFO, with the byte count of a last beat
  typedef struct packed {
    logic [DATA_W-1:0]     data;
    logic [KEEP_CNT_W-1:0] bytes;
    logic                  last;
    logic                  sof;
    logic [COLL_W-1:0]     collector;
  } rpt_beat_t;

  // Beat on the report port
  typedef struct packed {
    logic [DATA_W-1:0] data;
    logic [KEEP_W-1:0] keep;
    logic              last;
    logic              sof;
    logic [COLL_W-1:0] collector;
  } rpt_port_t;

endpackage
