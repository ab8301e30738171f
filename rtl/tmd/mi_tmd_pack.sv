// =============================================================================
// mi_tmd_pack.sv : metadata word selection and packing
// =============================================================================

module mi_tmd_pack
  import mi_pkg::*;
  import mi_tmd_pkg::*;
(
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    input  logic [    BITMAP_W-1:0]             i_bitmap,
    input  logic [      WORD_W-1:0]             i_node_id,
    input  logic [      PORT_W-1:0]             i_ig_port,
    input  logic [      PORT_W-1:0]             i_eg_port,
    input  logic [       LAT_W-1:0]             i_latency,
    input  logic [       QID_W-1:0]             i_qid,
    input  logic [     DEPTH_W-1:0]             i_deq_depth,
    input  logic [        TS_W-1:0]             i_ig_ts,
    input  logic [        TS_W-1:0]             i_eg_time,
    input  logic [       AVG_W-1:0]             i_qavg,
    input  logic [      WORD_W-1:0]             i_util,
    input  logic [     DEPTH_W-1:0]             i_enq_depth,
    input  logic [      CONT_W-1:0]             i_user,
    output logic [MD_MAX_WORDS-1:0][WORD_W-1:0] o_md,
    output logic [    MD_CNT_W-1:0]             o_md_words
);

  // i_bitmap is taken two cycles before the word fields, and o_md follows
  // the word fields by one cycle. o_md[0] is the first word on the wire.

  // ===========================================================================
  // Candidate words in wire order
  // ===========================================================================
  localparam int NUM_CAND = MD_MAX_WORDS;
  localparam int CAND_NODE = 0;
  localparam int CAND_PORTS = 1;
  localparam int CAND_LATENCY = 2;
  localparam int CAND_QUEUE = 3;
  localparam int CAND_IG_HI = 4;
  localparam int CAND_IG_LO = 5;
  localparam int CAND_EG_HI = 6;
  localparam int CAND_EG_LO = 7;
  localparam int CAND_QAVG = 8;
  localparam int CAND_UTIL = 9;
  localparam int CAND_ENQ = 10;
  localparam int CAND_USER = 11;
  localparam int POS_W = $clog2(NUM_CAND + 1);

  logic [NUM_CAND-1:0]             enable;
  logic [NUM_CAND-1:0][WORD_W-1:0] candidate;

  assign enable[CAND_NODE]       = i_bitmap[BM_NODE_ID];
  assign enable[CAND_PORTS]      = i_bitmap[BM_PORTS];
  assign enable[CAND_LATENCY]    = i_bitmap[BM_LATENCY];
  assign enable[CAND_QUEUE]      = i_bitmap[BM_QUEUE];
  assign enable[CAND_IG_HI]      = i_bitmap[BM_IG_TS];
  assign enable[CAND_IG_LO]      = i_bitmap[BM_IG_TS];
  assign enable[CAND_EG_HI]      = i_bitmap[BM_EG_TS];
  assign enable[CAND_EG_LO]      = i_bitmap[BM_EG_TS];
  assign enable[CAND_QAVG]       = i_bitmap[BM_QAVG];
  assign enable[CAND_UTIL]       = i_bitmap[BM_UTIL];
  assign enable[CAND_ENQ]        = i_bitmap[BM_ENQ_DEPTH];
  assign enable[CAND_USER]       = i_bitmap[BM_USER];

  assign candidate[CAND_NODE]    = i_node_id;
  assign candidate[CAND_PORTS]   = {i_ig_port, i_eg_port};
  assign candidate[CAND_LATENCY] = i_latency;
  assign candidate[CAND_QUEUE]   = {QUEUE_PAD_W'(0), i_qid, QUEUE_DEPTH_W'(i_deq_depth)};
  assign candidate[CAND_IG_HI]   = WORD_W'(i_ig_ts[TS_W-1:WORD_W]);
  assign candidate[CAND_IG_LO]   = i_ig_ts[WORD_W-1:0];
  assign candidate[CAND_EG_HI]   = WORD_W'(i_eg_time[TS_W-1:WORD_W]);
  assign candidate[CAND_EG_LO]   = i_eg_time[WORD_W-1:0];
  assign candidate[CAND_QAVG]    = WORD_W'(i_qavg);
  assign candidate[CAND_UTIL]    = i_util;
  assign candidate[CAND_ENQ]     = WORD_W'(i_enq_depth);
  assign candidate[CAND_USER]    = i_user;

  // ===========================================================================
  // Prefix sum
  // ===========================================================================
  logic [NUM_CAND-1:0][POS_W-1:0] position;
  logic [NUM_CAND-1:0]            enable_r;
  logic [NUM_CAND-1:0][POS_W-1:0] position_r;
  logic [MD_CNT_W-1:0]            count_r;

  always_comb begin
    logic [POS_W-1:0] running;
    running = '0;
    for (int i = 0; i < NUM_CAND; i++) begin
      position[i] = running;
      running = running + POS_W'(enable[i]);
    end
  end

  always_ff @(posedge i_clk) begin
    enable_r   <= enable;
    position_r <= position;
    count_r    <= MD_CNT_W'(position[NUM_CAND-1] + POS_W'(enable[NUM_CAND-1]));
  end

  // ===========================================================================
  // One-hot selects
  // ===========================================================================
  // Output word j can only come from candidate j or a later one.
  logic [NUM_CAND-1:0][NUM_CAND-1:0] select;
  logic [NUM_CAND-1:0][NUM_CAND-1:0] select_r;
  logic [MD_CNT_W-1:0]               count_select_r;

  always_comb begin
    select = '0;
    for (int j = 0; j < NUM_CAND; j++) begin
      for (int i = j; i < NUM_CAND; i++) begin
        select[j][i] = enable_r[i] && (position_r[i] == POS_W'(j));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    select_r       <= select;
    count_select_r <= count_r;
  end

  // ===========================================================================
  // Word multiplexers
  // ===========================================================================
  logic [MD_MAX_WORDS-1:0][WORD_W-1:0] md;
  logic [MD_MAX_WORDS-1:0][WORD_W-1:0] md_r;
  logic [    MD_CNT_W-1:0]             md_words_r;

  always_comb begin
    md = '0;
    for (int j = 0; j < NUM_CAND; j++) begin
      for (int i = j; i < NUM_CAND; i++) begin
        md[j] = md[j] | ({WORD_W{select_r[j][i]}} & candidate[i]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    md_r       <= md;
    md_words_r <= count_select_r;
  end

  assign o_md       = md_r;
  assign o_md_words = md_words_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  logic [NUM_CAND-1:0][NUM_CAND-1:0] placed;

  always_comb begin
    for (int i = 0; i < NUM_CAND; i++) begin
      for (int j = 0; j < NUM_CAND; j++) begin
        placed[i][j] = select_r[j][i];
      end
    end
  end

  for (genvar j = 0; j < NUM_CAND; j++) begin : g_onehot
    a_select_one :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(select_r[j]))
    else $error("mi_tmd_pack: word %0d selects more than one candidate", j);

    a_word_count :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (|select_r[j]) == (MD_CNT_W'(j) < count_select_r))
    else $error("mi_tmd_pack: word %0d filled against the word count", j);

    a_placed_once :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(placed[j]))
    else $error("mi_tmd_pack: candidate %0d placed twice", j);
  end

endmodule
