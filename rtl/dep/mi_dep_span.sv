// =============================================================================
// mi_dep_span.sv : word-granular span insert or delete across beats
// =============================================================================

module mi_dep_span #(
    parameter  int BEAT_BYTES = 128,
    parameter  int WORD_BYTES = 4,
    parameter  int MAX_WORDS  = 12,
    parameter  int SPAN_W     = 8,
    parameter  int OFF_W      = 9,
    parameter  int HEAD_W     = 1,
    parameter  int TAIL_W     = 1,
    localparam int BEAT_W     = 8 * BEAT_BYTES,
    localparam int COUNT_W    = $clog2(BEAT_BYTES + 1),
    localparam int MD_BYTES   = MAX_WORDS * WORD_BYTES
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    // Frame in, span and head valid with the first beat
    input  logic                  i_valid,
    output logic                  o_ready,
    input  logic [    BEAT_W-1:0] i_data,
    input  logic [   COUNT_W-1:0] i_bytes,
    input  logic                  i_last,
    input  logic                  i_delete,
    input  logic [     OFF_W-1:0] i_off,
    input  logic [    SPAN_W-1:0] i_words,
    input  logic [MD_BYTES*8-1:0] i_md,
    input  logic [    HEAD_W-1:0] i_head,
    input  logic [    TAIL_W-1:0] i_tail,
    // Frame out
    output logic                  o_valid,
    input  logic                  i_ready,
    output logic [    BEAT_W-1:0] o_data,
    output logic [BEAT_BYTES-1:0] o_keep,
    output logic                  o_first,
    output logic                  o_last,
    output logic [    HEAD_W-1:0] o_head,
    output logic [    TAIL_W-1:0] o_tail
);

  localparam int WORD_W = 8 * WORD_BYTES;
  localparam int GRAINS = BEAT_BYTES / WORD_BYTES;
  localparam int GRAIN_W = $clog2(GRAINS);
  localparam int SKIP_W = SPAN_W - GRAIN_W;
  localparam int REL_W = OFF_W + 2;
  localparam int SHIFT_W = $clog2(2 * BEAT_BYTES + 1);
  localparam int SUM_W = COUNT_W + 1;

  typedef logic signed [REL_W-1:0] rel_t;

  localparam rel_t BEAT_REL = rel_t'(BEAT_BYTES);

  // ===========================================================================
  // Span of a new frame
  // ===========================================================================
  // Output beat j takes the bytes behind the span from input beats j + q and
  // j + q + 1, moved down by r bytes, where 4D = 128q + r. An insertion is
  // q = -1 and r = 128 - 4I. So one granule select serves every beat of a
  // frame, and a deleting frame reads beats 0 to q without an output beat.
  logic               new_delete;
  logic               new_pass;
  logic [GRAIN_W-1:0] new_grain;
  logic [ SKIP_W-1:0] new_skip;
  logic [COUNT_W-1:0] new_adjust;

  always_comb begin
    new_pass   = i_words == '0;
    new_delete = i_delete && !new_pass;
    new_skip   = '0;
    if (new_delete) begin
      new_grain  = i_words[GRAIN_W-1:0];
      new_skip   = i_words[SPAN_W-1:GRAIN_W];
      new_adjust = COUNT_W'(BEAT_BYTES) - COUNT_W'(new_grain) * COUNT_W'(WORD_BYTES);
    end else begin
      new_grain  = GRAIN_W'(-i_words[GRAIN_W-1:0]);
      new_adjust = new_pass ? '0 : COUNT_W'(i_words) * COUNT_W'(WORD_BYTES);
    end
  end

  // ===========================================================================
  // Frame state
  // ===========================================================================
  // rel is the span offset measured from the start of the next output beat.
  // It stops at -BEAT_BYTES, where no inserted byte can reach. The first two
  // input beats of a deleting frame are kept for the bytes ahead of the span,
  // because its first two output beats leave after them.
  logic                              open_r;
  logic                              second_r;
  logic                              flush_r;
  logic                              out_valid_r;
  logic                              started_r;
  logic                              delete_r;
  logic                              pass_r;
  logic [   GRAIN_W-1:0]             grain_r;
  logic [    SKIP_W-1:0]             skip_r;
  logic [   COUNT_W-1:0]             adjust_r;
  rel_t                              rel_r;
  logic [    SPAN_W-1:0]             words_r;
  logic [MD_BYTES*8-1:0]             md_r;
  logic [    BEAT_W-1:0]             prev_r;
  logic [           1:0][BEAT_W-1:0] front_r;
  logic [   COUNT_W-1:0]             flush_bytes_r;
  logic [    HEAD_W-1:0]             head_r;
  logic [    TAIL_W-1:0]             tail_r;

  logic                              first;
  logic                              absorb;
  logic                              free;
  logic                              take;
  logic                              emit;
  logic                              fresh;

  assign first  = !open_r;
  assign absorb = first ? new_delete : delete_r && skip_r != '0;
  assign free   = !out_valid_r || i_ready;

  // A flush beat ends the frame before, so a new frame may start beside it
  // only when its first beat leaves no output beat.
  assign o_ready = flush_r ? free && absorb : absorb || free;
  assign take    = i_valid && o_ready;
  assign emit    = flush_r ? free : take && !absorb;
  assign fresh   = !flush_r && first;

  // ===========================================================================
  // Byte lanes
  // ===========================================================================
  function automatic logic [BEAT_BYTES-1:0] lanes_below(input rel_t limit);
    logic [BEAT_BYTES-1:0] lanes;
    if (limit <= 0) begin
      lanes = '0;
    end else if (limit >= BEAT_REL) begin
      lanes = '1;
    end else begin
      lanes = (BEAT_BYTES'(1) << limit) - 1'b1;
    end
    return lanes;
  endfunction

  function automatic logic [BEAT_W-1:0] spread(input logic [BEAT_BYTES-1:0] lanes);
    logic [BEAT_W-1:0] mask;
    for (int b = 0; b < BEAT_BYTES; b++) begin
      mask[8*b+:8] = {8{lanes[b]}};
    end
    return mask;
  endfunction

  logic                  delete;
  logic                  pass;
  logic [   GRAIN_W-1:0] grain;
  rel_t                  rel;
  logic [    SPAN_W-1:0] words;
  logic [MD_BYTES*8-1:0] md;
  logic [   COUNT_W-1:0] adjust;
  logic                  started;
  logic [    BEAT_W-1:0] current;
  logic [  2*BEAT_W-1:0] joined;
  logic [    BEAT_W-1:0] shifted;
  logic [    BEAT_W-1:0] front;
  logic [   COUNT_W-1:0] ins_bytes;
  logic [BEAT_BYTES-1:0] front_lanes;
  logic [BEAT_BYTES-1:0] md_lanes;
  logic [   SHIFT_W-1:0] place_shift;
  logic [    BEAT_W-1:0] inserted;
  logic [    BEAT_W-1:0] front_mask;
  logic [    BEAT_W-1:0] md_mask;
  logic [    BEAT_W-1:0] built;

  assign delete  = fresh ? new_delete : delete_r;
  assign pass    = fresh ? new_pass : pass_r;
  assign grain   = fresh ? new_grain : grain_r;
  assign rel     = fresh ? rel_t'({1'b0, i_off}) : rel_r;
  assign words   = fresh ? i_words : words_r;
  assign md      = fresh ? i_md : md_r;
  assign adjust  = first ? new_adjust : adjust_r;
  assign started = fresh ? 1'b0 : started_r;
  assign current = flush_r ? '0 : i_data;

  // One granule shifter across the two beats
  assign joined  = {current, prev_r};
  assign shifted = BEAT_W'(joined >> (WORD_W * grain));

  // Bytes ahead of the span come from the beat itself, except in a deleting
  // frame, where they come from the first two beats it kept.
  always_comb begin
    front = current;
    if (delete) begin
      front = started ? front_r[1] : front_r[0];
    end
  end

  assign ins_bytes   = (delete || pass) ? '0 : COUNT_W'(words) * COUNT_W'(WORD_BYTES);
  assign front_lanes = pass ? '1 : lanes_below(rel);
  assign md_lanes    = lanes_below(rel + rel_t'(ins_bytes)) & ~front_lanes;

  // Inserted bytes sit BEAT_BYTES up in the placement vector, so a right
  // shift by BEAT_BYTES - rel lines byte 0 up with lane rel.
  always_comb begin
    place_shift = '0;
    if (rel < BEAT_REL) begin
      place_shift = SHIFT_W'(BEAT_REL - rel);
    end
  end

  assign inserted = BEAT_W'({md, {(8 * BEAT_BYTES) {1'b0}}} >> (8 * place_shift));

  assign front_mask = spread(front_lanes);
  assign md_mask = spread(md_lanes);
  assign built = (front & front_mask) | (inserted & md_mask) | (shifted & ~(front_mask | md_mask));

  // ===========================================================================
  // Output length
  // ===========================================================================
  // The last input beat gives i_bytes + 4I output bytes when inserting and
  // 128 - r + i_bytes when deleting. Past one beat, the rest follows in a
  // flush beat built from the held last beat.
  logic [  SUM_W-1:0] total;
  logic               needs_flush;
  logic [COUNT_W-1:0] out_bytes;
  logic               out_last;

  assign total       = SUM_W'(i_bytes) + SUM_W'(adjust);
  assign needs_flush = i_last && total > SUM_W'(BEAT_BYTES);

  always_comb begin
    out_bytes = COUNT_W'(BEAT_BYTES);
    out_last  = 1'b0;
    if (flush_r) begin
      out_bytes = flush_bytes_r;
      out_last  = 1'b1;
    end else if (i_last && !needs_flush) begin
      out_bytes = COUNT_W'(total);
      out_last  = 1'b1;
    end
  end

  // ===========================================================================
  // Registers
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r      <= 1'b0;
      second_r    <= 1'b0;
      flush_r     <= 1'b0;
      out_valid_r <= 1'b0;
      started_r   <= 1'b0;
    end else begin
      if (take) begin
        open_r   <= !i_last;
        second_r <= first && !i_last;
      end
      if (emit) begin
        flush_r <= 1'b0;
      end
      if (take && needs_flush) begin
        flush_r <= 1'b1;
      end
      if (free) begin
        out_valid_r <= emit;
      end
      if (emit) begin
        started_r <= 1'b1;
      end
      if (take && first && absorb) begin
        started_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (emit) begin
      rel_r <= (rel > 0) ? rel - BEAT_REL : -BEAT_REL;
    end
    if (take) begin
      prev_r <= i_data;
      if (first) begin
        delete_r   <= new_delete;
        pass_r     <= new_pass;
        grain_r    <= new_grain;
        skip_r     <= new_skip;
        adjust_r   <= new_adjust;
        words_r    <= i_words;
        md_r       <= i_md;
        head_r     <= i_head;
        front_r[0] <= i_data;
        if (absorb) begin
          rel_r <= rel_t'({1'b0, i_off});
        end
      end else if (absorb) begin
        skip_r <= skip_r - 1'b1;
      end
      if (second_r) begin
        front_r[1] <= i_data;
      end
      if (i_last) begin
        flush_bytes_r <= COUNT_W'(total - SUM_W'(BEAT_BYTES));
        tail_r        <= i_tail;
      end
    end
    if (emit) begin
      o_data  <= built & spread(lanes_below(rel_t'({1'b0, out_bytes})));
      o_keep  <= lanes_below(rel_t'({1'b0, out_bytes}));
      o_first <= !started;
      o_last  <= out_last;
      o_head  <= started ? '0 : (fresh ? i_head : head_r);
      o_tail  <= out_last ? (flush_r ? tail_r : i_tail) : '0;
    end
  end

  assign o_valid = out_valid_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  if (MD_BYTES >= BEAT_BYTES || BEAT_BYTES % WORD_BYTES != 0 || (1 << GRAIN_W) != GRAINS ||
      SKIP_W < 1) begin : g_size_check
    $error("mi_dep_span: spans must be whole words and inserted bytes fit one beat");
  end

  localparam int FLAGS_W = HEAD_W + TAIL_W + 2;

  logic                  held_r;
  logic [    BEAT_W-1:0] held_data_r;
  logic [BEAT_BYTES-1:0] held_keep_r;
  logic [   FLAGS_W-1:0] held_flags_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= 1'b0;
    end else begin
      held_r <= o_valid && !i_ready;
    end
  end

  always_ff @(posedge i_clk) begin
    held_data_r  <= o_data;
    held_keep_r  <= o_keep;
    held_flags_r <= {o_first, o_last, o_head, o_tail};
  end

  a_out_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !held_r || (o_valid && o_data == held_data_r && o_keep == held_keep_r &&
      {o_first, o_last, o_head, o_tail} == held_flags_r))
  else $error("mi_dep_span: output changed while not accepted");

  // Bytes out of each frame, input plus inserted less deleted. A deleting
  // frame can start while the last beat of the frame before it waits at the
  // output, so the lengths of two frames are kept.
  localparam int TALLY_W = 16;

  logic [TALLY_W-1:0]              taken_r;
  logic [TALLY_W-1:0]              added_r;
  logic [TALLY_W-1:0]              removed_r;
  logic [TALLY_W-1:0]              span_end_r;
  logic [TALLY_W-1:0]              sent_r;
  logic [COUNT_W-1:0]              out_count_r;
  logic [        1:0][TALLY_W-1:0] expect_r;
  logic                            in_side_r;
  logic                            out_side_r;

  logic [TALLY_W-1:0]              frame_in;
  logic [TALLY_W-1:0]              added;
  logic [TALLY_W-1:0]              removed;
  logic [TALLY_W-1:0]              span_end;
  logic                            out_done;

  assign out_done = o_valid && i_ready && o_last;
  assign frame_in = taken_r + TALLY_W'(i_bytes);
  assign added = first ? (new_delete ? '0 : TALLY_W'(new_adjust)) : added_r;
  assign removed = first ? (new_delete ? TALLY_W'(i_words) * TALLY_W'(WORD_BYTES) : '0) : removed_r;
  assign span_end = first ? TALLY_W'(i_off) + removed : span_end_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      taken_r    <= '0;
      sent_r     <= '0;
      in_side_r  <= 1'b0;
      out_side_r <= 1'b0;
    end else begin
      if (take) begin
        taken_r <= i_last ? '0 : frame_in;
        if (i_last) begin
          in_side_r <= !in_side_r;
        end
      end
      if (o_valid && i_ready) begin
        sent_r <= o_last ? '0 : sent_r + TALLY_W'(out_count_r);
        if (o_last) begin
          out_side_r <= !out_side_r;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (take && first) begin
      added_r    <= added;
      removed_r  <= removed;
      span_end_r <= span_end;
    end
    for (int side = 0; side < 2; side++) begin
      if (take && i_last && in_side_r == 1'(side)) begin
        expect_r[side] <= frame_in + added - removed;
      end
    end
    if (emit) begin
      out_count_r <= out_bytes;
    end
  end

  a_bytes_conserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !out_done || sent_r + TALLY_W'(out_count_r) == expect_r[out_side_r])
  else
    $error(
        "mi_dep_span: frame left with %0d bytes, %0d expected",
        sent_r + TALLY_W'(out_count_r),
        expect_r[out_side_r]
    );

  a_keep_form :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !o_valid || (o_keep != '0 && (o_keep & (o_keep + 1'b1)) == '0 && (o_last || &o_keep)))
  else $error("mi_dep_span: output keep not a full run from lane 0");

  a_in_bytes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_valid || (i_bytes != '0 && i_bytes <= COUNT_W'(BEAT_BYTES) &&
      (i_last || i_bytes == COUNT_W'(BEAT_BYTES))))
  else $error("mi_dep_span: input beat byte count out of range");

  a_in_words :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_valid && first && !i_delete) || 32'(i_words) <= MAX_WORDS)
  else $error("mi_dep_span: more inserted words than configured");

  a_insert_in_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(take && i_last && !delete && !pass) || rel <= rel_t'({1'b0, i_bytes}))
  else $error("mi_dep_span: insertion offset past the end of the frame");

  // The bytes ahead of a deleted span lie in the first two beats, and the
  // span ends inside the frame and leaves at least one byte.
  a_delete_offset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_valid && first && new_delete) || 32'(i_off) <= 2 * BEAT_BYTES)
  else $error("mi_dep_span: deleted span starts past the second beat");

  a_delete_in_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(take && i_last && (first ? new_delete : delete_r)) ||
      (span_end <= taken_r + TALLY_W'(i_bytes) && frame_in > removed &&
      (first || skip_r <= SKIP_W'(1))))
  else $error("mi_dep_span: deleted span runs past the end of the frame");

endmodule
