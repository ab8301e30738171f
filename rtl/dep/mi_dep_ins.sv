// =============================================================================
// mi_dep_ins.sv : byte-granular insertion with carry across beats
// =============================================================================

module mi_dep_ins #(
    parameter  int BEAT_BYTES = 128,
    parameter  int WORD_BYTES = 4,
    parameter  int MAX_WORDS  = 12,
    parameter  int OFF_W      = 9,
    parameter  int HEAD_W     = 1,
    parameter  int TAIL_W     = 1,
    localparam int BEAT_W     = 8 * BEAT_BYTES,
    localparam int COUNT_W    = $clog2(BEAT_BYTES + 1),
    localparam int WORDS_W    = $clog2(MAX_WORDS + 1),
    localparam int MD_BYTES   = MAX_WORDS * WORD_BYTES
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    // Frame in, descriptor and head valid with the first beat
    input  logic                  i_valid,
    output logic                  o_ready,
    input  logic [    BEAT_W-1:0] i_data,
    input  logic [   COUNT_W-1:0] i_bytes,
    input  logic                  i_last,
    input  logic [     OFF_W-1:0] i_off,
    input  logic [   WORDS_W-1:0] i_words,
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
  localparam int CARRY_W = WORD_W * MAX_WORDS;
  localparam int REL_W = OFF_W + 2;
  localparam int SHIFT_W = $clog2(2 * BEAT_BYTES + 1);
  localparam int SUM_W = COUNT_W + 1;

  typedef logic signed [REL_W-1:0] rel_t;

  localparam rel_t BEAT_REL = rel_t'(BEAT_BYTES);

  // ===========================================================================
  // Frame state
  // ===========================================================================
  // rel is the insertion offset measured from the start of the beat being
  // built. It stops at -BEAT_BYTES, where no inserted byte can reach.
  logic                  open_r;
  logic                  extra_r;
  logic                  out_valid_r;
  rel_t                  rel_r;
  logic [   WORDS_W-1:0] words_r;
  logic [MD_BYTES*8-1:0] md_r;
  logic [   CARRY_W-1:0] carry_r;
  logic [   COUNT_W-1:0] extra_bytes_r;
  logic [    TAIL_W-1:0] tail_r;

  logic                  advance;
  logic                  take;
  logic                  first;
  rel_t                  rel;
  logic [   WORDS_W-1:0] words;
  logic [MD_BYTES*8-1:0] md;
  logic [    BEAT_W-1:0] current;

  assign advance = !out_valid_r || i_ready;
  assign o_ready = advance && !extra_r;
  assign take    = i_valid && o_ready;
  assign first   = !open_r && !extra_r;
  assign rel     = first ? rel_t'({1'b0, i_off}) : rel_r;
  assign words   = first ? i_words : words_r;
  assign md      = first ? i_md : md_r;
  assign current = extra_r ? '0 : i_data;

  // ===========================================================================
  // Byte lanes
  // ===========================================================================
  // Lanes below rel keep their bytes, the next 4n lanes take inserted bytes,
  // and the rest take the input 4n bytes earlier, from this beat or the
  // carry of the previous one.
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

  logic [       COUNT_W-1:0] ins_bytes;
  logic [    BEAT_BYTES-1:0] keep_lanes;
  logic [    BEAT_BYTES-1:0] md_lanes;
  logic [BEAT_W+CARRY_W-1:0] joined;
  logic [        BEAT_W-1:0] shifted;
  logic [       SHIFT_W-1:0] place_shift;
  logic [        BEAT_W-1:0] inserted;
  logic [        BEAT_W-1:0] keep_mask;
  logic [        BEAT_W-1:0] md_mask;
  logic [        BEAT_W-1:0] built;

  assign ins_bytes = COUNT_W'(words) * COUNT_W'(WORD_BYTES);
  assign keep_lanes = lanes_below(rel);
  assign md_lanes = lanes_below(rel + rel_t'(ins_bytes)) & ~keep_lanes;

  assign joined = {current, carry_r};
  assign shifted = BEAT_W'(joined >> (WORD_W * (MAX_WORDS - 32'(words))));

  // Inserted bytes sit BEAT_BYTES up in the placement vector, so a right
  // shift by BEAT_BYTES - rel lines byte 0 up with lane rel.
  always_comb begin
    place_shift = '0;
    if (rel < BEAT_REL) begin
      place_shift = SHIFT_W'(BEAT_REL - rel);
    end
  end

  assign inserted = BEAT_W'({md, {(8 * BEAT_BYTES) {1'b0}}} >> (8 * place_shift));

  assign keep_mask = spread(keep_lanes);
  assign md_mask = spread(md_lanes);
  assign built = (current & keep_mask) | (inserted & md_mask) | (shifted & ~(keep_mask | md_mask));

  // ===========================================================================
  // Output length
  // ===========================================================================
  logic [  SUM_W-1:0] total;
  logic               needs_extra;
  logic [COUNT_W-1:0] out_bytes;
  logic               out_last;

  assign total       = SUM_W'(i_bytes) + SUM_W'(ins_bytes);
  assign needs_extra = i_last && (total > SUM_W'(BEAT_BYTES));

  always_comb begin
    out_bytes = COUNT_W'(BEAT_BYTES);
    out_last  = 1'b0;
    if (extra_r) begin
      out_bytes = extra_bytes_r;
      out_last  = 1'b1;
    end else if (i_last && !needs_extra) begin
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
      extra_r     <= 1'b0;
      out_valid_r <= 1'b0;
    end else begin
      if (take) begin
        open_r <= !i_last;
      end
      if (advance) begin
        extra_r     <= take && needs_extra;
        out_valid_r <= take || extra_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      rel_r         <= (rel > 0) ? rel - BEAT_REL : -BEAT_REL;
      words_r       <= words;
      md_r          <= md;
      carry_r       <= i_data[BEAT_W-1-:CARRY_W];
      extra_bytes_r <= COUNT_W'(total - SUM_W'(BEAT_BYTES));
      tail_r        <= i_tail;
    end
    if (advance && (take || extra_r)) begin
      o_data  <= built & spread(lanes_below(rel_t'({1'b0, out_bytes})));
      o_keep  <= lanes_below(rel_t'({1'b0, out_bytes}));
      o_first <= !extra_r && first;
      o_last  <= out_last;
      o_head  <= (!extra_r && first) ? i_head : '0;
      o_tail  <= out_last ? (extra_r ? tail_r : i_tail) : '0;
    end
  end

  assign o_valid = out_valid_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  if (MD_BYTES >= BEAT_BYTES || BEAT_BYTES % WORD_BYTES != 0) begin : g_size_check
    $error("mi_dep_ins: inserted bytes must fit one beat in whole words");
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
  else $error("mi_dep_ins: output changed while not accepted");

  // Bytes out of each frame, input plus inserted
  localparam int TALLY_W = 16;

  logic [TALLY_W-1:0] taken_r;
  logic [TALLY_W-1:0] frame_in_r;
  logic [TALLY_W-1:0] added_r;
  logic [TALLY_W-1:0] sent_r;
  logic [COUNT_W-1:0] out_count_r;
  logic               out_done;

  assign out_done = o_valid && i_ready && o_last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      taken_r <= '0;
      sent_r  <= '0;
    end else begin
      if (take) begin
        taken_r <= i_last ? '0 : taken_r + TALLY_W'(i_bytes);
      end
      if (o_valid && i_ready) begin
        sent_r <= o_last ? '0 : sent_r + TALLY_W'(out_count_r);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (take && i_last) begin
      frame_in_r <= taken_r + TALLY_W'(i_bytes);
    end
    if (take && first) begin
      added_r <= TALLY_W'(ins_bytes);
    end
    if (advance && (take || extra_r)) begin
      out_count_r <= out_bytes;
    end
  end

  a_bytes_conserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !out_done || sent_r + TALLY_W'(out_count_r) == frame_in_r + added_r)
  else
    $error(
        "mi_dep_ins: frame left with %0d bytes, %0d expected",
        sent_r + TALLY_W'(out_count_r),
        frame_in_r + added_r
    );

  a_keep_form :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !o_valid || (o_keep != '0 && (o_keep & (o_keep + 1'b1)) == '0 && (o_last || &o_keep)))
  else $error("mi_dep_ins: output keep not a full run from lane 0");

  a_in_bytes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_valid || (i_bytes != '0 && i_bytes <= COUNT_W'(BEAT_BYTES) &&
      (i_last || i_bytes == COUNT_W'(BEAT_BYTES))))
  else $error("mi_dep_ins: input beat byte count out of range");

  a_in_words :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_valid && first) || 32'(i_words) <= MAX_WORDS)
  else $error("mi_dep_ins: more inserted words than configured");

  a_offset_in_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(take && i_last && ins_bytes != '0) || rel <= rel_t'({1'b0, i_bytes}))
  else $error("mi_dep_ins: insertion offset past the end of the frame");

endmodule
