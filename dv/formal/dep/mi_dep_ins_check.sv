// =============================================================================
// mi_dep_ins_check.sv : byte conservation properties of the inserter
// =============================================================================

module mi_dep_ins_check #(
    parameter  int BEAT_BYTES = 128,
    parameter  int WORD_BYTES = 4,
    parameter  int MAX_WORDS  = 12,
    parameter  int OFF_W      = 9,
    parameter  int POS_W      = 16,
    localparam int BEAT_W     = 8 * BEAT_BYTES,
    localparam int COUNT_W    = $clog2(BEAT_BYTES + 1),
    localparam int WORDS_W    = $clog2(MAX_WORDS + 1),
    localparam int MD_BYTES   = MAX_WORDS * WORD_BYTES,
    localparam int MD_IDX_W   = $clog2(MD_BYTES)
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    // Inserter input
    input  logic                  i_in_valid,
    input  logic                  i_in_ready,
    input  logic [    BEAT_W-1:0] i_in_data,
    input  logic [   COUNT_W-1:0] i_in_bytes,
    input  logic                  i_in_last,
    input  logic [     OFF_W-1:0] i_in_off,
    input  logic [   WORDS_W-1:0] i_in_words,
    input  logic [MD_BYTES*8-1:0] i_in_md,
    // Inserter output
    input  logic                  i_out_valid,
    input  logic                  i_out_ready,
    input  logic [    BEAT_W-1:0] i_out_data,
    input  logic [BEAT_BYTES-1:0] i_out_keep,
    input  logic                  i_out_first,
    input  logic                  i_out_last,
    // Input byte and inserted byte followed in every frame
    input  logic [     POS_W-1:0] i_track,
    input  logic [  MD_IDX_W-1:0] i_track_md,
    // Input frame state, for the environment
    output logic [     POS_W-1:0] o_in_pos,
    output logic [     OFF_W-1:0] o_in_off,
    output logic [   WORDS_W-1:0] o_in_words
);

  // Byte of a vector by index, zero past its end
  function automatic logic [7:0] beat_byte(input logic [BEAT_W-1:0] data,
                                           input logic [POS_W:0] index);
    logic [7:0] value;
    value = '0;
    for (int b = 0; b < BEAT_BYTES; b++) begin
      if (index == (POS_W + 1)'(b)) begin
        value = data[8*b+:8];
      end
    end
    return value;
  endfunction

  function automatic logic [7:0] md_byte(input logic [MD_BYTES*8-1:0] data,
                                         input logic [MD_IDX_W-1:0] index);
    logic [7:0] value;
    value = '0;
    for (int b = 0; b < MD_BYTES; b++) begin
      if (index == MD_IDX_W'(b)) begin
        value = data[8*b+:8];
      end
    end
    return value;
  endfunction

  // ===========================================================================
  // Input side: frame record and the followed byte
  // ===========================================================================
  logic                  in_take;
  logic                  in_open_r;
  logic [     POS_W-1:0] in_pos_r;
  logic                  in_done_r;
  logic [     POS_W-1:0] in_len_r;
  logic [     OFF_W-1:0] off_r;
  logic [     POS_W-1:0] added_r;
  logic [   WORDS_W-1:0] words_r;
  logic [MD_BYTES*8-1:0] md_r;
  logic [     POS_W-1:0] track_r;
  logic [  MD_IDX_W-1:0] track_md_r;
  logic                  seen_r;
  logic [           7:0] seen_byte_r;
  logic [           7:0] in_frames_r;
  logic [           7:0] out_frames_r;

  logic                  in_first;
  logic [     OFF_W-1:0] off_now;
  logic [     POS_W-1:0] track_now;
  logic                  hit;
  logic [     POS_W-1:0] hit_lane;

  assign in_take    = i_in_valid && i_in_ready;
  assign in_first   = !in_open_r;
  assign off_now    = in_first ? i_in_off : off_r;
  assign track_now  = in_first ? i_track : track_r;
  assign hit_lane   = track_now - (in_first ? '0 : in_pos_r);
  assign hit        = hit_lane < POS_W'(i_in_bytes) && (in_first || track_now >= in_pos_r);
  assign o_in_pos   = in_first ? '0 : in_pos_r;
  assign o_in_off   = off_now;
  assign o_in_words = in_first ? i_in_words : words_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_open_r   <= 1'b0;
      in_done_r   <= 1'b0;
      seen_r      <= 1'b0;
      in_frames_r <= '0;
    end else if (in_take) begin
      in_open_r <= !i_in_last;
      in_done_r <= i_in_last;
      if (in_first) begin
        in_frames_r <= in_frames_r + 1'b1;
        seen_r      <= hit;
      end else if (hit) begin
        seen_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (in_take) begin
      in_pos_r <= o_in_pos + POS_W'(i_in_bytes);
      in_len_r <= o_in_pos + POS_W'(i_in_bytes);
      if (hit) begin
        seen_byte_r <= beat_byte(i_in_data, {1'b0, hit_lane});
      end
      if (in_first) begin
        off_r      <= i_in_off;
        added_r    <= POS_W'(i_in_words) * POS_W'(WORD_BYTES);
        words_r    <= i_in_words;
        md_r       <= i_in_md;
        track_r    <= i_track;
        track_md_r <= i_track_md;
      end
    end
  end

  // ===========================================================================
  // Output side
  // ===========================================================================
  // Output positions get one more bit, so a followed byte near the top of
  // the position range cannot wrap onto the start of the next frame.
  localparam int WIDE_W = POS_W + 1;

  logic               out_take;
  logic [  POS_W-1:0] out_pos_r;
  logic [COUNT_W-1:0] out_bytes;
  logic [ WIDE_W-1:0] out_pos;
  logic [ WIDE_W-1:0] expect_pos;
  logic [ WIDE_W-1:0] expect_lane;
  logic               expect_here;
  logic [ WIDE_W-1:0] md_pos;
  logic [ WIDE_W-1:0] md_lane;
  logic               md_here;

  assign out_take = i_out_valid && i_out_ready;

  always_comb begin
    out_bytes = '0;
    for (int b = 0; b < BEAT_BYTES; b++) begin
      out_bytes = out_bytes + COUNT_W'(i_out_keep[b]);
    end
  end

  assign out_pos = WIDE_W'(out_pos_r);
  assign expect_pos  = (track_r < POS_W'(off_r)) ? WIDE_W'(track_r) :
      WIDE_W'(track_r) + WIDE_W'(added_r);
  assign expect_lane = expect_pos - out_pos;
  assign expect_here = expect_pos >= out_pos && expect_lane < WIDE_W'(out_bytes);
  assign md_pos = WIDE_W'(off_r) + WIDE_W'(track_md_r);
  assign md_lane = md_pos - out_pos;
  assign md_here     = POS_W'(track_md_r) < added_r && md_pos >= out_pos &&
      md_lane < WIDE_W'(out_bytes);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_pos_r    <= '0;
      out_frames_r <= '0;
    end else if (out_take) begin
      out_pos_r <= i_out_last ? '0 : out_pos_r + POS_W'(out_bytes);
      if (i_out_first) begin
        out_frames_r <= out_frames_r + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  // Every input byte leaves at its own offset, or 4n bytes later when it lies
  // at or behind the insertion offset.
  p_byte_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(out_take && expect_here) ||
      (seen_r && beat_byte(
      i_out_data, expect_lane
  ) == seen_byte_r))
  else $error("mi_dep_ins_check: input byte %0d lost or moved", track_r);

  p_byte_inserted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(out_take && md_here) || beat_byte(
      i_out_data, md_lane
  ) == md_byte(
      md_r, track_md_r
  ))
  else $error("mi_dep_ins_check: inserted byte %0d wrong", track_md_r);

  p_frame_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(out_take && i_out_last) ||
      (in_done_r && out_pos_r + POS_W'(out_bytes) == in_len_r + added_r))
  else $error("mi_dep_ins_check: output frame length wrong");

  p_frame_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !out_take || i_out_first == (out_pos_r == '0))
  else $error("mi_dep_ins_check: start of frame flag misplaced");

  p_frame_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      in_frames_r - out_frames_r <= 8'd1 &&
      !(out_take && i_out_first && in_frames_r == out_frames_r))
  else $error("mi_dep_ins_check: output frame without its input frame");

  p_no_early_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(out_take && !i_out_last && in_done_r) ||
      out_pos_r + POS_W'(out_bytes) < in_len_r + added_r)
  else $error("mi_dep_ins_check: output frame runs past its length");

endmodule
