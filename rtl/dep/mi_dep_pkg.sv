// =============================================================================
// mi_dep_pkg.sv : deparser sizes, types and helpers
// =============================================================================

package mi_dep_pkg;
  import mi_pkg::*;

  // ===========================================================================
  // Sizes
  // ===========================================================================
  localparam int HALF_W = 16;
  localparam int WIN_HALVES = WIN_BYTES / 2;
  localparam int HALF_IDX_W = $clog2(WIN_HALVES);
  localparam int HALF_POS_W = HALF_IDX_W + 1;
  localparam int MD_WORD_BYTES = 4;
  localparam int MD_BYTES = MD_MAX_WORDS * MD_WORD_BYTES;
  localparam int WORDS_W = $clog2(MD_MAX_WORDS + 1);
  localparam int INS_OFF_W = WIN_OFF_W + 1;
  localparam int WB_SEL_W = $clog2(NUM_CONT) + 1;
  localparam int SB_HEAD_W = PORT_W + QID_W;
  localparam int BEAT_HALVES = BEAT_BYTES / 2;

  // Registers from the pop of an entry to the result FIFO push. The FIFO,
  // the inserter's output register and the output slice take the other
  // three cycles of DEP_LAT.
  localparam int HDR_STAGES = DEP_LAT - 3;

  // Result FIFO entries, enough for one frame per cycle through the pipeline
  localparam int RES_DEPTH = 8;
  localparam int WIN_DEPTH = 4;
  localparam int BODY_DEPTH = 16;

  // Block beats past the window, at most seven wholly inside the longest
  // block and the copy of the beat that holds its end
  localparam int BLK_DEPTH = 8;
  localparam int BLK_BEATS_W = $clog2(BLK_DEPTH);

  // Requests with clone beats still due, as many as the tracker of mi_rpt holds
  localparam int CLONE_DUE_MAX = 8;

  // Bit slices of the three FIFOs, each a block of under 60,000 cells in the
  // reduced layout
  localparam int WIN_SLICES = 4;
  localparam int BODY_SLICES = 2;
  localparam int BLK_SLICES = 2;
  localparam int RES_SLICES = 4;

  // ===========================================================================
  // Field positions in halfwords from the header start
  // ===========================================================================
  localparam int IPV4_LEN_HALF = 1;
  localparam int IPV4_CSUM_HALF = 5;
  localparam int IPV4_ADDR_HALF = 6;
  localparam int IPV4_ADDR_END = 10;
  localparam int IPV6_LEN_HALF = 2;
  localparam int IPV6_ADDR_HALF = 4;
  localparam int IPV6_ADDR_END = 20;
  localparam int UDP_LEN_HALF = 2;
  localparam int UDP_CSUM_HALF = 3;
  localparam int TCP_CSUM_HALF = 8;
  localparam int TEL_BLOCK_BYTES = SHIM_BYTES + TEL_BYTES;

  // ===========================================================================
  // Types
  // ===========================================================================
  typedef logic [WIN_BYTES-1:0][7:0] window_t;
  typedef logic [WIN_HALVES-1:0][HALF_W-1:0] halves_t;

  // Body beat after keep normalization
  typedef struct packed {
    logic [DATA_W-1:0]     data;
    logic [KEEP_CNT_W-1:0] bytes;
    logic                  last;
    logic                  late_err;
  } dep_beat_t;

  // Extent of the first one or two beats of a frame
  typedef struct packed {
    logic                  two_beats;
    logic                  ends;
    logic [KEEP_CNT_W-1:0] last_bytes;
    logic                  late_err;
  } dep_shape_t;

  // First one or two beats of a frame as received, with what the read-ahead
  // found up to the end of the telemetry block: the frame ended before the
  // block did (cut), the beats past the window that went to the block queue
  // (blk_beats wholly inside the block, and blk_copy for the copy of the beat
  // that holds its end), and the ones' complement sum of the block words in
  // the beats past the window. The sum is the low field, because it reaches
  // the window queue a few cycles after the rest.
  typedef struct packed {
    window_t                data;
    dep_shape_t             shape;
    logic                   cut;
    logic [BLK_BEATS_W-1:0] blk_beats;
    logic                   blk_copy;
    logic [TAG_W-1:0]       tag;
    logic [HALF_W-1:0]      body_sum;
  } dep_win_t;

  localparam int WIN_HEAD_W = $bits(dep_win_t) - HALF_W;

  // Header instance as the checksum logic sees it
  typedef struct packed {
    logic                  ipv4;
    logic                  ipv6;
    logic                  udp;
    logic                  tcp;
    logic [HALF_IDX_W-1:0] half;
  } dep_hdr_t;

  // What the span edit needs for the rest of the frame: span_words words
  // inserted (the metadata) or deleted at byte span_off, the number of beats
  // past the window that follow a report request on the clone stream, the
  // block queue entries of the frame, and whether the second window beat
  // lies wholly inside a stripped block
  typedef struct packed {
    dep_shape_t             shape;
    logic                   early_err;
    logic                   span_delete;
    logic [INS_OFF_W-1:0]   span_off;
    logic [SHIM_LEN_W-1:0]  span_words;
    logic [MD_BYTES*8-1:0]  md;
    logic [RPT_BEATS_W-1:0] clone_beats;
    logic [BLK_BEATS_W-1:0] blk_beats;
    logic                   blk_copy;
    logic                   skip_second;
    logic [PORT_W-1:0]      eg_port;
    logic [QID_W-1:0]       qid;
  } dep_info_t;

  // Block queue command of a frame: stripped, sends a report, block beats
  // and copy
  typedef struct packed {
    logic                   strip;
    logic                   clone;
    logic [BLK_BEATS_W-1:0] beats;
    logic                   copy;
  } blk_cmd_t;

  // Edited window
  typedef struct packed {
    window_t   data;
    dep_info_t info;
  } dep_res_t;

  // Output beat with its first- and last-beat fields
  typedef struct packed {
    logic [DATA_W-1:0]     data;
    logic [KEEP_W-1:0]     keep;
    logic [KEEP_CNT_W-1:0] bytes;
    logic                  last;
    logic                  sof;
    logic [PORT_W-1:0]     eg_port;
    logic [QID_W-1:0]      qid;
    logic                  err;
  } dep_out_t;

  // ===========================================================================
  // Helpers
  // ===========================================================================
  // Big-endian halfwords, the lower byte address in bits 15:8
  function automatic halves_t to_halves(input window_t window);
    halves_t halves;
    for (int q = 0; q < WIN_HALVES; q++) begin
      halves[q] = {window[2*q], window[2*q+1]};
    end
    return halves;
  endfunction

  function automatic window_t from_halves(input halves_t halves);
    window_t window;
    for (int q = 0; q < WIN_HALVES; q++) begin
      window[2*q]   = halves[q][15:8];
      window[2*q+1] = halves[q][7:0];
    end
    return window;
  endfunction

  // Ones' complement sum of two halfwords, 0xFFFF and 0x0000 both mean zero
  function automatic logic [HALF_W-1:0] add_ones(input logic [HALF_W-1:0] a,
                                                 input logic [HALF_W-1:0] b);
    logic [HALF_W:0] sum;
    sum = {1'b0, a} + {1'b0, b};
    return sum[HALF_W-1:0] + HALF_W'(sum[HALF_W]);
  endfunction

endpackage
