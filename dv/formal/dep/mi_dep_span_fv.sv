// =============================================================================
// mi_dep_span_fv.sv : formal harness of the span edit at a narrow bus
// =============================================================================

module mi_dep_span_fv (
    input logic        i_clk,
    input logic        i_rst_n,
    input logic        i_valid,
    input logic [63:0] i_data,
    input logic [ 3:0] i_bytes,
    input logic        i_last,
    input logic        i_delete,
    input logic [ 4:0] i_off,
    input logic [ 3:0] i_words,
    input logic [47:0] i_md,
    input logic        i_ready,
    // Followed bytes, taken by the properties with the first beat
    input logic [ 7:0] i_track,
    input logic [ 2:0] i_track_md
);

  // The formal tools start from any register value, so the first cycle is a
  // reset. Eight-byte beats of four two-byte words keep every case of the
  // full size. Up to three inserted words give insertion in the first, second
  // or a later beat, at the end of a frame and an extra beat. Up to 15
  // deleted words give spans inside one beat, across a beat boundary and over
  // whole beats, ending at the last byte of the frame or before it.
  localparam int BEAT_BYTES = 8;
  localparam int WORD_BYTES = 2;
  localparam int MAX_WORDS = 3;
  localparam int SPAN_W = 4;
  localparam int OFF_W = 5;
  localparam int POS_W = 8;
  localparam int WINDOW_BYTES = 2 * BEAT_BYTES;
  localparam int MAX_FRAME = 24 * BEAT_BYTES;

  logic              ready;
  logic              out_valid;
  logic [      63:0] out_data;
  logic [       7:0] out_keep;
  logic              out_first;
  logic              out_last;
  logic              out_head;
  logic              out_tail;
  logic [ POS_W-1:0] in_pos;
  logic [ OFF_W-1:0] in_off;
  logic              in_delete;
  logic [SPAN_W-1:0] in_words;
  logic [ POS_W-1:0] in_end;
  logic [ POS_W-1:0] span_end;
  logic [ POS_W-1:0] span_bytes;

  mi_dep_span #(
      .BEAT_BYTES(BEAT_BYTES),
      .WORD_BYTES(WORD_BYTES),
      .MAX_WORDS (MAX_WORDS),
      .SPAN_W    (SPAN_W),
      .OFF_W     (OFF_W),
      .HEAD_W    (1),
      .TAIL_W    (1)
  ) u_dut (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (i_valid),
      .o_ready (ready),
      .i_data  (i_data),
      .i_bytes (i_bytes),
      .i_last  (i_last),
      .i_delete(i_delete),
      .i_off   (i_off),
      .i_words (i_words),
      .i_md    (i_md),
      .i_head  (1'b1),
      .i_tail  (1'b1),
      .o_valid (out_valid),
      .i_ready (i_ready),
      .o_data  (out_data),
      .o_keep  (out_keep),
      .o_first (out_first),
      .o_last  (out_last),
      .o_head  (out_head),
      .o_tail  (out_tail)
  );

  mi_dep_span_check #(
      .BEAT_BYTES(BEAT_BYTES),
      .WORD_BYTES(WORD_BYTES),
      .MAX_WORDS (MAX_WORDS),
      .SPAN_W    (SPAN_W),
      .OFF_W     (OFF_W),
      .POS_W     (POS_W)
  ) u_check (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (i_valid),
      .i_in_ready (ready),
      .i_in_data  (i_data),
      .i_in_bytes (i_bytes),
      .i_in_last  (i_last),
      .i_in_delete(i_delete),
      .i_in_off   (i_off),
      .i_in_words (i_words),
      .i_in_md    (i_md),
      .i_out_valid(out_valid),
      .i_out_ready(i_ready),
      .i_out_data (out_data),
      .i_out_keep (out_keep),
      .i_out_first(out_first),
      .i_out_last (out_last),
      .i_track    (i_track),
      .i_track_md (i_track_md),
      .o_in_pos   (in_pos),
      .o_in_off   (in_off),
      .o_in_delete(in_delete),
      .o_in_words (in_words)
  );

  // ===========================================================================
  // Environment
  // ===========================================================================
  // Beats before the last are full and the span starts in the two-beat
  // window. An insertion point lies inside the frame, and a deleted span ends
  // inside it and leaves at least one byte, as the deparser guarantees.
  // Frames stop at 24 beats, so the position counters of the properties
  // never wrap.
  logic reset_seen_r = 1'b0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reset_seen_r <= 1'b1;
    end
  end

  assign in_end     = in_pos + POS_W'(i_bytes);
  assign span_bytes = POS_W'(in_words) * POS_W'(WORD_BYTES);
  assign span_end   = POS_W'(in_off) + span_bytes;

  always_comb begin
    if (!reset_seen_r) begin
      assume (!i_rst_n);
    end
    if (i_valid) begin
      assume (i_last ? (i_bytes != 4'd0 && i_bytes <= 4'(BEAT_BYTES)) : i_bytes == 4'(BEAT_BYTES));
      assume (32'(in_off) <= WINDOW_BYTES);
      assume (in_delete || 32'(in_words) <= MAX_WORDS);
      assume (!i_last || in_words == '0 || in_delete || in_end >= POS_W'(in_off));
      assume (!i_last || !in_delete || (in_end >= span_end && in_end > span_bytes));
      assume (32'(in_pos) + 32'(i_bytes) <= MAX_FRAME);
    end
  end

  // Head on the first beat, tail on the last
  a_head_on_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !out_valid || out_head == out_first)
  else $error("mi_dep_span_fv: head flag off the first beat");

  a_tail_on_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !out_valid || out_tail == out_last)
  else $error("mi_dep_span_fv: tail flag off the last beat");

endmodule
