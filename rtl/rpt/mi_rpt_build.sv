// =============================================================================
// mi_rpt_build.sv : report frame assembly, one beat per cycle
// =============================================================================

module mi_rpt_build
  import mi_pkg::*;
  import mi_rpt_pkg::*;
(
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    // Request queue head
    input  logic                               i_valid,
    input  rpt_entry_t                         i_entry,
    output logic                               o_ready,
    // Clone beats past the window, in request order
    input  logic                               i_clone_valid,
    input  logic          [        DATA_W-1:0] i_clone,
    output logic                               o_clone_ready,
    input  rpt_template_t [NUM_COLLECTORS-1:0] i_template,
    // Report FIFO push, which always has room for an admitted report
    output logic                               o_valid,
    output rpt_beat_t                          o_beat
);

  localparam int WORD_SHIFT_W = 2;

  // ===========================================================================
  // Beat sequencing
  // ===========================================================================
  // Report beat j holds the clone bytes of frame beats j - 1 and j. Frame
  // beats 0 and 1 are the window, later ones wait on the clone queue.
  logic [RPT_BEATS_W-1:0] beat_r;
  logic                   need_clone;
  logic                   issue;
  logic                   last;
  logic [     DATA_W-1:0] frame_beat;

  assign need_clone = (beat_r >= RPT_BEATS_W'(WIN_BEATS)) && (beat_r < i_entry.frame_beats);
  assign issue = i_valid && (!need_clone || i_clone_valid);
  assign last = (beat_r == i_entry.last_beat);
  assign o_ready = issue && last;
  assign o_clone_ready = issue && need_clone;

  always_comb begin
    frame_beat = '0;
    if (beat_r < RPT_BEATS_W'(WIN_BEATS)) begin
      frame_beat = i_entry.clone[DATA_W*beat_r[0]+:DATA_W];
    end else if (need_clone) begin
      frame_beat = i_clone;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_r <= '0;
    end else if (issue) begin
      beat_r <= last ? '0 : beat_r + 1'b1;
    end
  end

  // ===========================================================================
  // Template, header and metadata
  // ===========================================================================
  rpt_template_t                  collector_template;
  rpt_head_t                      head;
  logic          [IP_FIELD_W-1:0] ip_length;
  logic          [IP_FIELD_W-1:0] udp_length;
  logic          [KEEP_CNT_W-1:0] last_bytes;

  assign collector_template = i_template[i_entry.collector];
  assign ip_length = IP_FIELD_W'(i_entry.length) - IP_FIELD_W'(IPV4_OFF);
  assign udp_length = IP_FIELD_W'(i_entry.length) - IP_FIELD_W'(UDP_OFF);
  assign last_bytes = (i_entry.length[BEAT_SHIFT-1:0] == '0) ? KEEP_CNT_W'(BEAT_BYTES) :
      KEEP_CNT_W'(i_entry.length[BEAT_SHIFT-1:0]);

  always_comb begin
    logic [31:0] word0;
    head = '0;
    for (int b = 0; b < RPT_TMPL_BYTES; b++) begin
      head[b] = collector_template[b/4][31-8*(b%4)-:8];
    end
    head[IPV4_LEN_OFF] = ip_length[IP_FIELD_W-1:8];
    head[IPV4_LEN_OFF+1] = ip_length[7:0];
    head[IPV4_CSUM_OFF] = '0;
    head[IPV4_CSUM_OFF+1] = '0;
    head[UDP_LEN_OFF] = udp_length[IP_FIELD_W-1:8];
    head[UDP_LEN_OFF+1] = udp_length[7:0];
    head[UDP_CSUM_OFF] = '0;
    head[UDP_CSUM_OFF+1] = '0;

    word0 = {
      HDR_VERSION_W'(RPT_VERSION),
      i_entry.reasons,
      i_entry.md_words,
      1'b0,
      HDR_CLONE_W'(i_entry.clone_bytes)
    };
    for (int b = 0; b < 4; b++) begin
      head[RPT_HDR_OFF+b]   = word0[31-8*b-:8];
      head[RPT_HDR_OFF+4+b] = i_entry.seq[31-8*b-:8];
      head[RPT_HDR_OFF+8+b] = i_entry.node_id[31-8*b-:8];
    end
    head[RPT_HDR_OFF+12] = 8'(i_entry.qid);
    head[RPT_HDR_OFF+13] = '0;
    head[RPT_HDR_OFF+14] = 8'(i_entry.frame_len[LEN_W-1:8]);
    head[RPT_HDR_OFF+15] = i_entry.frame_len[7:0];

    for (int w = 0; w < MD_MAX_WORDS; w++) begin
      for (int b = 0; b < 4; b++) begin
        if (MD_CNT_W'(w) < i_entry.md_words) begin
          head[RPT_MD_OFF+4*w+b] = i_entry.md[w][31-8*b-:8];
        end
      end
    end
  end

  // IPv4 header words, checksum field zero
  logic [IPV4_WORDS-1:0][IP_FIELD_W-1:0] ip_words;
  logic [IP_FIELD_W-1:0]                 ip_sum;
  logic [IP_FIELD_W-1:0]                 ip_carry;

  always_comb begin
    for (int w = 0; w < IPV4_WORDS; w++) begin
      ip_words[w] = {head[IPV4_OFF+2*w], head[IPV4_OFF+2*w+1]};
    end
  end

  mi_csa #(
      .TERMS(IPV4_WORDS)
  ) u_ip_csa (
      .i_terms(ip_words),
      .o_sum  (ip_sum),
      .o_carry(ip_carry)
  );

  // ===========================================================================
  // Stage 1: beat selected
  // ===========================================================================
  logic                       s1_valid_r;
  logic                       s1_first_r;
  logic                       s1_last_r;
  logic      [KEEP_CNT_W-1:0] s1_bytes_r;
  logic      [    KEEP_W-1:0] s1_keep_r;
  logic      [  MD_CNT_W-1:0] s1_words_r;
  logic      [    COLL_W-1:0] s1_collector_r;
  logic      [    DATA_W-1:0] s1_current_r;
  logic      [    DATA_W-1:0] s1_previous_r;
  rpt_head_t                  s1_head_r;
  logic      [IP_FIELD_W-1:0] s1_sum_r;
  logic      [IP_FIELD_W-1:0] s1_carry_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= issue;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      s1_first_r     <= (beat_r == '0);
      s1_last_r      <= last;
      s1_bytes_r     <= last ? last_bytes : KEEP_CNT_W'(BEAT_BYTES);
      s1_keep_r      <= last ? lanes_below(last_bytes) : '1;
      s1_words_r     <= i_entry.md_words;
      s1_collector_r <= i_entry.collector;
      s1_current_r   <= frame_beat;
      s1_previous_r  <= (beat_r == '0) ? '0 : s1_current_r;
      s1_head_r      <= head;
      s1_sum_r       <= ip_sum;
      s1_carry_r     <= ip_carry;
    end
  end

  // ===========================================================================
  // Stage 2: clone shifted behind the metadata
  // ===========================================================================
  // The clone starts at byte 58 + 4m, so a report beat is a window of the
  // two frame beats, one of thirteen positions.
  logic      [  2*DATA_W-1:0] pair;
  logic      [    DATA_W-1:0] shifted;
  logic      [    DATA_W-1:0] head_bytes;
  logic      [  IP_FIELD_W:0] fold;
  logic      [IP_FIELD_W-1:0] checksum;
  rpt_beat_t                  beat_nxt;

  assign pair = {s1_current_r, s1_previous_r};

  always_comb begin
    shifted = '0;
    for (int w = 0; w <= MD_MAX_WORDS; w++) begin
      if (s1_words_r == MD_CNT_W'(w)) begin
        shifted = pair[8*(BEAT_BYTES-RPT_MD_OFF-(w<<WORD_SHIFT_W))+:DATA_W];
      end
    end
  end

  // Ones' complement sum of the carry-save pair, inverted into the header
  assign fold = {1'b0, s1_sum_r} + {1'b0, s1_carry_r};

  always_comb begin
    logic      [IP_FIELD_W-1:0] folded;
    rpt_head_t                  with_checksum;
    folded = fold[IP_FIELD_W-1:0] + IP_FIELD_W'(fold[IP_FIELD_W]);
    checksum = ~folded;
    with_checksum = s1_head_r;
    with_checksum[IPV4_CSUM_OFF] = checksum[IP_FIELD_W-1:8];
    with_checksum[IPV4_CSUM_OFF+1] = checksum[7:0];
    head_bytes = s1_first_r ? DATA_W'(with_checksum) : '0;
  end

  always_comb begin
    beat_nxt.data      = (shifted | head_bytes) & bytes_of(s1_keep_r);
    beat_nxt.bytes     = s1_bytes_r;
    beat_nxt.last      = s1_last_r;
    beat_nxt.sof       = s1_first_r;
    beat_nxt.collector = s1_collector_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_valid <= 1'b0;
    end else begin
      o_valid <= s1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_valid_r) begin
      o_beat <= beat_nxt;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
  a_entry_formed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid |-> i_entry.md_words <= MD_CNT_W'(MD_MAX_WORDS) &&
      i_entry.last_beat < RPT_BEATS_W'(RPT_MAX_BEATS) &&
      i_entry.frame_beats <= i_entry.last_beat + 1'b1)
  else $error("mi_rpt_build: malformed queue entry");

  a_clone_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_clone_ready |-> i_clone_valid && i_valid)
  else $error("mi_rpt_build: clone beat taken out of turn");

  a_beats_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid |-> o_beat.bytes != '0 && (o_beat.last || o_beat.bytes == KEEP_CNT_W'(BEAT_BYTES)))
  else $error("mi_rpt_build: short beat inside a report");

endmodule
