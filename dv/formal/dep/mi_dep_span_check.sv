// =============================================================================
// mi_dep_span_check.sv : byte conservation properties of the span edit
// =============================================================================

module mi_dep_span_check #(
    parameter  int BEAT_BYTES = 128,
    parameter  int WORD_BYTES = 4,
    parameter  int MAX_WORDS  = 12,
    parameter  int SPAN_W     = 8,
    parameter  int OFF_W      = 9,
    parameter  int POS_W      = 16,
    localparam int BEAT_W     = 8 * BEAT_BYTES,
    localparam int COUNT_W    = $clog2(BEAT_BYTES + 1),
    localparam int MD_BYTES   = MAX_WORDS * WORD_BYTES,
    localparam int MD_IDX_W   = $clog2(MD_BYTES)
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    // Span edit input
    input  logic                  i_in_valid,
    input  logic                  i_in_ready,
    input  logic [    BEAT_W-1:0] i_in_data,
    input  logic [   COUNT_W-1:0] i_in_bytes,
    input  logic                  i_in_last,
    input  logic                  i_in_delete,
    input  logic [     OFF_W-1:0] i_in_off,
    input  logic [    SPAN_W-1:0] i_in_words,
    input  logic [MD_BYTES*8-1:0] i_in_md,
    // Span edit output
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
    output logic                  o_in_delete,
    output logic [    SPAN_W-1:0] o_in_words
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
  // Frame records
  // ===========================================================================
  // A deleting frame can start while the last beat of the frame before it
  // still waits at the output, so two frames keep their own records, one
  // for each value of bit 0 of the frame number.
  logic [       1:0]                 rec_done_r;
  logic [       1:0]                 rec_seen_r;
  logic [       1:0][           7:0] rec_byte_r;
  logic [       1:0][     POS_W-1:0] rec_len_r;
  logic [       1:0][     OFF_W-1:0] rec_off_r;
  logic [       1:0][     POS_W-1:0] rec_added_r;
  logic [       1:0][     POS_W-1:0] rec_removed_r;
  logic [       1:0][MD_BYTES*8-1:0] rec_md_r;
  logic [       1:0][     POS_W-1:0] rec_track_r;
  logic [       1:0][  MD_IDX_W-1:0] rec_track_md_r;

  // ===========================================================================
  // Input side
  // ===========================================================================
  logic                              in_take;
  logic                              in_open_r;
  logic                              in_slot_r;
  logic [ POS_W-1:0]                 in_pos_r;
  logic                              in_delete_r;
  logic [SPAN_W-1:0]                 in_words_r;
  logic [       7:0]                 in_frames_r;
  logic [       7:0]                 out_frames_r;
  logic [       7:0]                 done_frames_r;

  logic                              in_first;
  logic                              in_slot;
  logic [ POS_W-1:0]                 track_now;
  logic                              hit;
  logic [ POS_W-1:0]                 hit_lane;
  logic [ POS_W-1:0]                 span_bytes;

  assign in_take     = i_in_valid && i_in_ready;
  assign in_first    = !in_open_r;
  assign in_slot     = in_first ? in_frames_r[0] : in_slot_r;
  assign track_now   = in_first ? i_track : rec_track_r[in_slot_r];
  assign hit_lane    = track_now - (in_first ? '0 : in_pos_r);
  assign hit         = hit_lane < POS_W'(i_in_bytes) && (in_first || track_now >= in_pos_r);
  assign o_in_pos    = in_first ? '0 : in_pos_r;
  assign o_in_off    = in_first ? i_in_off : rec_off_r[in_slot_r];
  assign o_in_delete = in_first ? i_in_delete : in_delete_r;
  assign o_in_words  = in_first ? i_in_words : in_words_r;
  assign span_bytes  = POS_W'(i_in_words) * POS_W'(WORD_BYTES);

  // Records are written under constant indexes, because the formal front
  // end fills a variable-index write with undefined bits.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_open_r   <= 1'b0;
      in_frames_r <= '0;
      rec_done_r  <= '0;
      rec_seen_r  <= '0;
    end else if (in_take) begin
      in_open_r <= !i_in_last;
      if (in_first) begin
        in_frames_r <= in_frames_r + 1'b1;
      end
      for (int s = 0; s < 2; s++) begin
        if (in_slot == 1'(s)) begin
          rec_done_r[s] <= i_in_last;
          if (in_first) begin
            rec_seen_r[s] <= hit;
          end else if (hit) begin
            rec_seen_r[s] <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (in_take) begin
      in_pos_r <= o_in_pos + POS_W'(i_in_bytes);
      if (in_first) begin
        in_slot_r   <= in_slot;
        in_delete_r <= i_in_delete;
        in_words_r  <= i_in_words;
      end
      for (int s = 0; s < 2; s++) begin
        if (in_slot == 1'(s)) begin
          rec_len_r[s] <= o_in_pos + POS_W'(i_in_bytes);
          if (hit) begin
            rec_byte_r[s] <= beat_byte(i_in_data, {1'b0, hit_lane});
          end
          if (in_first) begin
            rec_off_r[s]      <= i_in_off;
            rec_added_r[s]    <= i_in_delete ? '0 : span_bytes;
            rec_removed_r[s]  <= i_in_delete ? span_bytes : '0;
            rec_md_r[s]       <= i_in_md;
            rec_track_r[s]    <= i_track;
            rec_track_md_r[s] <= i_track_md;
          end
        end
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
  logic               out_slot;
  logic [  POS_W-1:0] out_pos_r;
  logic [COUNT_W-1:0] out_bytes;
  logic [ WIDE_W-1:0] out_pos;
  logic [ WIDE_W-1:0] track_pos;
  logic [ WIDE_W-1:0] span_start;
  logic [ WIDE_W-1:0] span_end;
  logic               track_kept;
  logic [ WIDE_W-1:0] expect_pos;
  logic [ WIDE_W-1:0] expect_lane;
  logic               expect_here;
  logic [ WIDE_W-1:0] md_pos;
  logic [ WIDE_W-1:0] md_lane;
  logic               md_here;
  logic [  POS_W-1:0] out_len;

  assign out_take = i_out_valid && i_out_ready;
  assign out_slot = done_frames_r[0];

  always_comb begin
    out_bytes = '0;
    for (int b = 0; b < BEAT_BYTES; b++) begin
      out_bytes = out_bytes + COUNT_W'(i_out_keep[b]);
    end
  end

  // A byte ahead of the span keeps its offset. Behind it, a byte moves back
  // by the inserted bytes or forward by the deleted ones, and a byte inside
  // a deleted span never leaves.
  assign out_pos    = WIDE_W'(out_pos_r);
  assign track_pos  = WIDE_W'(rec_track_r[out_slot]);
  assign span_start = WIDE_W'(rec_off_r[out_slot]);
  assign span_end   = span_start + WIDE_W'(rec_removed_r[out_slot]);
  assign track_kept = track_pos < span_start || track_pos >= span_end;

  always_comb begin
    expect_pos = track_pos;
    if (track_pos >= span_start) begin
      expect_pos = track_pos + WIDE_W'(rec_added_r[out_slot]) - WIDE_W'(rec_removed_r[out_slot]);
    end
  end

  assign expect_lane = expect_pos - out_pos;
  assign expect_here = track_kept && expect_pos >= out_pos && expect_lane < WIDE_W'(out_bytes);
  assign md_pos = span_start + WIDE_W'(rec_track_md_r[out_slot]);
  assign md_lane = md_pos - out_pos;
  assign md_here     = POS_W'(rec_track_md_r[out_slot]) < rec_added_r[out_slot] &&
      md_pos >= out_pos && md_lane < WIDE_W'(out_bytes);
  assign out_len = rec_len_r[out_slot] + rec_added_r[out_slot] - rec_removed_r[out_slot];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_pos_r     <= '0;
      out_frames_r  <= '0;
      done_frames_r <= '0;
    end else if (out_take) begin
      out_pos_r <= i_out_last ? '0 : out_pos_r + POS_W'(out_bytes);
      if (i_out_first) begin
        out_frames_r <= out_frames_r + 1'b1;
      end
      if (i_out_last) begin
        done_frames_r <= done_frames_r + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  p_byte_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(out_take && expect_here) ||
      (rec_seen_r[out_slot] && beat_byte(
      i_out_data, expect_lane
  ) == rec_byte_r[out_slot]))
  else $error("mi_dep_span_check: input byte %0d lost or moved", track_pos);

  p_byte_inserted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(out_take && md_here) || beat_byte(
      i_out_data, md_lane
  ) == md_byte(
      rec_md_r[out_slot], rec_track_md_r[out_slot]
  ))
  else $error("mi_dep_span_check: inserted byte %0d wrong", rec_track_md_r[out_slot]);

  p_frame_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(out_take && i_out_last) ||
      (rec_done_r[out_slot] && out_pos_r + POS_W'(out_bytes) == out_len))
  else $error("mi_dep_span_check: output frame length wrong");

  p_frame_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !out_take || i_out_first == (out_pos_r == '0))
  else $error("mi_dep_span_check: start of frame flag misplaced");

  p_frame_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      in_frames_r - done_frames_r <= 8'd2 &&
      !(out_take && i_out_first && in_frames_r == done_frames_r))
  else $error("mi_dep_span_check: output frame without its input frame");

  p_no_early_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(out_take && !i_out_last && rec_done_r[out_slot]) || out_pos_r + POS_W'(out_bytes) < out_len)
  else $error("mi_dep_span_check: output frame runs past its length");

endmodule
