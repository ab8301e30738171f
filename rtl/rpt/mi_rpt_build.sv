// =============================================================================
// mi_rpt_build.sv : report frame assembly and report stream
// =============================================================================

module mi_rpt_build
  import mi_pkg::*;
  import mi_rpt_pkg::*;
(
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    // Report queue head
    input  logic                               i_valid,
    input  rpt_entry_t                         i_entry,
    output logic                               o_ready,
    input  rpt_template_t [NUM_COLLECTORS-1:0] i_template,
    // Report stream
    output logic                               o_r_tvalid,
    input  logic                               i_r_tready,
    output logic          [        DATA_W-1:0] o_r_tdata,
    output logic          [        KEEP_W-1:0] o_r_tkeep,
    output logic                               o_r_tlast,
    output logic                               o_r_sof,
    output logic          [        COLL_W-1:0] o_r_collector
);

  localparam int CLONE_MAX = RPT_CLONE_BYTES;
  localparam int BEAT_W = $clog2(BEAT_BYTES);
  localparam int SHIFT_STEPS = $clog2(MD_MAX_WORDS + 1);

  typedef struct packed {
    rpt_frame_t           frame;
    logic [RPT_LEN_W-1:0] length;
    logic [COLL_W-1:0]    collector;
  } report_t;

  // Keep of a beat that carries the first count bytes
  function automatic logic [KEEP_W-1:0] keep_of(input logic [BEAT_W:0] count);
    logic [KEEP_W-1:0] keep;
    for (int i = 0; i < KEEP_W; i++) begin
      keep[i] = (BEAT_W + 1)'(i) < count;
    end
    return keep;
  endfunction

  // ===========================================================================
  // Flow control
  // ===========================================================================
  // Each stage loads when the one after it is empty or empties in this cycle
  logic build_valid_r;
  logic sum_valid_r;
  logic out_free;
  logic sum_move;
  logic sum_free;
  logic build_move;
  logic build_free;
  logic take;

  assign out_free   = !o_r_tvalid || (i_r_tready && o_r_tlast);
  assign sum_move   = sum_valid_r && out_free;
  assign sum_free   = !sum_valid_r || sum_move;
  assign build_move = build_valid_r && sum_free;
  assign build_free = !build_valid_r || build_move;
  assign take       = i_valid && build_free;
  assign o_ready    = build_free;

  // ===========================================================================
  // Build, from the queue head
  // ===========================================================================
  logic          [CLONE_BYTES_W-1:0] clone_bytes;
  logic          [     MD_CNT_W-1:0] md_words;
  logic          [    RPT_LEN_W-1:0] length;
  rpt_template_t                     collector_template;
  rpt_frame_t                        head;
  rpt_frame_t                        metadata;
  rpt_frame_t                        clone;
  report_t                           build_nxt;
  report_t                           build_r;

  assign clone_bytes = (i_entry.clone_bytes > CLONE_BYTES_W'(CLONE_MAX)) ? CLONE_BYTES_W'(CLONE_MAX) :
      i_entry.clone_bytes;
  assign md_words = (i_entry.md_words > MD_CNT_W'(MD_MAX_WORDS)) ? MD_CNT_W'(MD_MAX_WORDS) :
      i_entry.md_words;
  assign length = RPT_LEN_W'(RPT_MD_OFF) + RPT_LEN_W'({md_words, 2'b00}) + RPT_LEN_W'(clone_bytes);
  assign collector_template = i_template[i_entry.collector];

  // Template with lengths, and the report header
  always_comb begin
    logic [IP_FIELD_W-1:0] ip_length;
    logic [IP_FIELD_W-1:0] udp_length;
    ip_length  = IP_FIELD_W'(length) - IP_FIELD_W'(IPV4_OFF);
    udp_length = IP_FIELD_W'(length) - IP_FIELD_W'(UDP_OFF);
    head       = '0;
    for (int b = 0; b < RPT_TMPL_BYTES; b++) begin
      head[b] = collector_template[b/4][31-8*(b%4)-:8];
    end
    head[IPV4_LEN_OFF]    = ip_length[IP_FIELD_W-1:8];
    head[IPV4_LEN_OFF+1]  = ip_length[7:0];
    head[IPV4_CSUM_OFF]   = '0;
    head[IPV4_CSUM_OFF+1] = '0;
    head[UDP_LEN_OFF]     = udp_length[IP_FIELD_W-1:8];
    head[UDP_LEN_OFF+1]   = udp_length[7:0];
    head[UDP_CSUM_OFF]    = '0;
    head[UDP_CSUM_OFF+1]  = '0;

    head[RPT_HDR_OFF]     = {4'(RPT_VERSION), 4'h0};
    head[RPT_HDR_OFF+1]   = 8'(i_entry.reasons);
    head[RPT_HDR_OFF+2]   = 8'(md_words);
    head[RPT_HDR_OFF+3]   = clone_bytes[7:0];
    for (int b = 0; b < 4; b++) begin
      head[RPT_HDR_OFF+4+b] = i_entry.seq[31-8*b-:8];
      head[RPT_HDR_OFF+8+b] = i_entry.node_id[31-8*b-:8];
    end
    head[RPT_HDR_OFF+12] = 8'(i_entry.qid);
    head[RPT_HDR_OFF+13] = '0;
    head[RPT_HDR_OFF+14] = 8'(i_entry.frame_len[LEN_W-1:8]);
    head[RPT_HDR_OFF+15] = i_entry.frame_len[7:0];
  end

  // Metadata words in wire order, none past the count
  always_comb begin
    metadata = '0;
    for (int w = 0; w < MD_MAX_WORDS; w++) begin
      for (int b = 0; b < 4; b++) begin
        if (MD_CNT_W'(w) < md_words) begin
          metadata[RPT_MD_OFF+4*w+b] = i_entry.md[w][31-8*b-:8];
        end
      end
    end
  end

  // Clone behind the metadata: a shift of 4m bytes in binary steps
  always_comb begin
    clone = '0;
    for (int b = 0; b < CLONE_MAX; b++) begin
      if (CLONE_BYTES_W'(b) < clone_bytes) begin
        clone[RPT_MD_OFF+b] = i_entry.clone[8*b+:8];
      end
    end
    for (int step = 0; step < SHIFT_STEPS; step++) begin
      if (md_words[step]) begin
        clone = clone << (32 * (1 << step));
      end
    end
  end

  assign build_nxt = '{
          frame: head | metadata | clone,
          length: length,
          collector: i_entry.collector
      };

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      build_valid_r <= 1'b0;
    end else if (build_free) begin
      build_valid_r <= take;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      build_r <= build_nxt;
    end
  end

  // ===========================================================================
  // Checksum sum
  // ===========================================================================
  logic       [CSUM_SUM_W-1:0] sum_nxt;
  logic       [CSUM_SUM_W-1:0] sum_r;
  rpt_frame_t                  sum_frame_r;
  logic       [    COLL_W-1:0] sum_collector_r;
  logic                        two_beats_r;
  logic       [    KEEP_W-1:0] first_keep_r;
  logic       [    KEEP_W-1:0] second_keep_r;

  // Ten header words through a carry-save tree and one adder
  always_comb begin
    logic [IPV4_WORDS-1:0][CSUM_SUM_W-1:0] level;
    logic [CSUM_SUM_W-1:0] a;
    logic [CSUM_SUM_W-1:0] b;
    logic [CSUM_SUM_W-1:0] c;
    int count;
    int next;
    for (int w = 0; w < IPV4_WORDS; w++) begin
      level[w] = CSUM_SUM_W'({build_r.frame[IPV4_OFF+2*w], build_r.frame[IPV4_OFF+2*w+1]});
    end
    count = IPV4_WORDS;
    for (int step = 0; step < IPV4_WORDS; step++) begin
      if (count > 2) begin
        next = 0;
        for (int group = 0; group < count / 3; group++) begin
          a             = level[3*group];
          b             = level[3*group+1];
          c             = level[3*group+2];
          level[next]   = a ^ b ^ c;
          level[next+1] = ((a & b) | (a & c) | (b & c)) << 1;
          next          = next + 2;
        end
        for (int rest = 3 * (count / 3); rest < count; rest++) begin
          level[next] = level[rest];
          next        = next + 1;
        end
        count = next;
      end
    end
    sum_nxt = level[0] + level[1];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sum_valid_r <= 1'b0;
    end else if (sum_free) begin
      sum_valid_r <= build_move;
    end
  end

  always_ff @(posedge i_clk) begin
    if (build_move) begin
      sum_r <= sum_nxt;
      sum_frame_r <= build_r.frame;
      sum_collector_r <= build_r.collector;
      two_beats_r <= (build_r.length > RPT_LEN_W'(BEAT_BYTES));
      first_keep_r <= (build_r.length > RPT_LEN_W'(BEAT_BYTES)) ? '1 : keep_of(
          (BEAT_W + 1)'(build_r.length)
      );
      second_keep_r <= keep_of((BEAT_W + 1)'(build_r.length - RPT_LEN_W'(BEAT_BYTES)));
    end
  end

  // ===========================================================================
  // Stream
  // ===========================================================================
  // Folded one's complement sum, inverted into the header on the way out
  logic       [  IP_FIELD_W:0] fold;
  logic       [IP_FIELD_W-1:0] checksum;
  rpt_frame_t                  out_frame;
  logic                        second_pending_r;
  logic       [    DATA_W-1:0] second_data_r;
  logic       [    KEEP_W-1:0] second_keep_hold_r;

  assign fold = (IP_FIELD_W + 1)'(sum_r[IP_FIELD_W-1:0])
      + (IP_FIELD_W + 1)'(sum_r[CSUM_SUM_W-1:IP_FIELD_W]);

  always_comb begin
    logic [IP_FIELD_W-1:0] folded;
    folded = fold[IP_FIELD_W-1:0] + IP_FIELD_W'(fold[IP_FIELD_W]);
    checksum = ~folded;
    out_frame = sum_frame_r;
    out_frame[IPV4_CSUM_OFF] = checksum[IP_FIELD_W-1:8];
    out_frame[IPV4_CSUM_OFF+1] = checksum[7:0];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_r_tvalid       <= 1'b0;
      o_r_tlast        <= 1'b0;
      o_r_sof          <= 1'b0;
      second_pending_r <= 1'b0;
    end else if (sum_move) begin
      o_r_tvalid       <= 1'b1;
      o_r_tlast        <= !two_beats_r;
      o_r_sof          <= 1'b1;
      second_pending_r <= two_beats_r;
    end else if (o_r_tvalid && i_r_tready) begin
      o_r_tvalid       <= second_pending_r;
      o_r_tlast        <= 1'b1;
      o_r_sof          <= 1'b0;
      second_pending_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (sum_move) begin
      o_r_tdata          <= out_frame[BEAT_BYTES-1:0];
      o_r_tkeep          <= first_keep_r;
      o_r_collector      <= sum_collector_r;
      second_data_r      <= out_frame[RPT_FRAME_BYTES-1:BEAT_BYTES];
      second_keep_hold_r <= second_keep_r;
    end else if (o_r_tvalid && i_r_tready && second_pending_r) begin
      o_r_tdata <= second_data_r;
      o_r_tkeep <= second_keep_hold_r;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
  a_hold_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_r_tvalid && !i_r_tready |=> o_r_tvalid)
  else $error("mi_rpt_build: report beat withdrawn");

  a_hold_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_r_tvalid && !i_r_tready |=> $stable(
      o_r_tdata
  ) && $stable(
      o_r_tkeep
  ) && $stable(
      o_r_tlast
  ) && $stable(
      o_r_sof
  ) && $stable(
      o_r_collector
  ))
  else $error("mi_rpt_build: report beat changed under backpressure");

  a_keep_formed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_r_tvalid |-> o_r_tkeep[0] && ((o_r_tkeep & (o_r_tkeep + 1'b1)) == '0) &&
      (o_r_tlast || (&o_r_tkeep)))
  else $error("mi_rpt_build: malformed report keep");

  a_two_beats :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_r_tvalid && !o_r_sof |-> o_r_tlast)
  else $error("mi_rpt_build: report longer than two beats");

endmodule
