// =============================================================================
// mi_rx_frame.sv : frame staging, header slots and delay line writes
// =============================================================================

module mi_rx_frame
  import mi_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_in_valid,
    input  logic          [DATA_W-1:0] i_in_data,
    input  logic          [KEEP_W-1:0] i_in_keep,
    input  logic                       i_in_last,
    input  logic                       i_in_sof,
    input  sideband_t                  i_in_sb,
    input  logic          [ LEN_W-1:0] i_runt_limit,
    input  logic          [ LEN_W-1:0] i_giant_limit,
    input  logic                       i_maint_take,
    input  maint_t                     i_maint,
    input  logic                       i_maint_long,
    input  logic                       i_port_closed,
    output logic                       o_maint_held,
    output logic                       o_maint_long,
    output logic                       o_maint_issue,
    output rx_slot_t                   o_slot,
    output logic                       o_slot_long,
    output logic                       o_dl_push,
    output dl_beat_t                   o_dl_beat,
    output frame_events_t              o_events,
    output logic                       o_held_valid,
    output logic                       o_void_close,
    output logic                       o_defer
);

  localparam int WIN_COUNT_W = $clog2(WIN_BYTES + 1);
  localparam int INDEX_W = 2;
  localparam logic [INDEX_W-1:0] INDEX_FIRST = INDEX_W'(1);
  localparam logic [INDEX_W-1:0] INDEX_SECOND = INDEX_W'(2);
  localparam logic [INDEX_W-1:0] INDEX_LATER = INDEX_W'(3);
  localparam logic [LEN_W-1:0] LEN_MAX = '1;
  localparam int HALF_W = WIN_W / 2;
  localparam int LONG_GAP = 2;
  localparam int GAP_W = $clog2(LONG_GAP + 1);

  // The slot takes the window from two beats, and the byte count before a
  // beat stops at 2^LEN_W exactly
  if (WIN_BEATS != 2 || (1 << LEN_W) % BEAT_BYTES != 0) begin : g_size_check
    $error("mi_rx_frame: the window must be two beats, and 2^LEN_W whole beats");
  end

  // ===========================================================================
  // Input beat decode
  // ===========================================================================
  logic [KEEP_CNT_W-1:0] in_count;
  logic [    KEEP_W-1:0] in_mask;
  logic                  in_zero;
  logic                  in_full;
  logic                  in_packed;
  logic                  in_bad;

  assign in_count  = keep_count(i_in_keep);
  assign in_mask   = lanes_below(in_count);
  assign in_zero   = ~|i_in_keep;
  assign in_full   = &i_in_keep;
  assign in_packed = i_in_keep[0] & ~|(i_in_keep[KEEP_W-1:1] & ~i_in_keep[KEEP_W-2:0]);
  assign in_bad    = i_in_last ? ~in_packed : ~in_full;

  // ===========================================================================
  // Staging register
  // ===========================================================================
  // Each beat of a frame waits here for its successor, so an abort or an
  // empty last beat can still turn it into the last beat of its frame.
  logic                       held_valid_r;
  logic                       held_last_r;
  logic                       held_defer_r;
  logic                       held_bad_r;
  logic                       held_bad_late_r;
  logic      [   INDEX_W-1:0] held_index_r;
  logic      [       LEN_W:0] held_base_r;
  logic      [KEEP_CNT_W-1:0] held_count_r;
  logic      [    DATA_W-1:0] held_data_r;
  sideband_t                  held_sb_r;
  logic      [    KEEP_W-1:0] held_mask;
  logic                       held_open;
  logic                       held_void;

  logic      [KEEP_CNT_W-1:0] held_count;

  assign held_open  = held_valid_r & ~held_last_r;

  // Every beat of an aborted frame arrived as a beat before the last, so it
  // counts whole even when its keep was malformed.
  assign held_count = (i_in_valid & i_in_sof & held_open) ? KEEP_CNT_W'(BEAT_BYTES) : held_count_r;
  assign held_mask  = lanes_below(held_count);

  // A first beat with no kept byte that ends its frame leaves nothing behind
  assign held_void  = (held_index_r == INDEX_FIRST) && (held_count == '0);

  // ===========================================================================
  // Beat classification
  // ===========================================================================
  logic               in_first;
  logic               in_cont;
  logic               in_discard;
  logic               in_abort;
  logic               in_zero_end;
  logic               deferred;
  logic [INDEX_W-1:0] in_index;

  assign in_first = i_in_valid & i_in_sof;
  assign in_cont = i_in_valid & ~i_in_sof & held_open;
  assign in_discard = i_in_valid & ~i_in_sof & ~held_open;
  assign in_abort = in_first & held_open;
  assign in_zero_end = in_cont & i_in_last & in_zero;
  assign in_index    = in_first ? INDEX_FIRST :
      (held_index_r == INDEX_LATER) ? INDEX_LATER : held_index_r + 1'b1;

  // A one-beat frame that aborts a one-beat frame shares its deciding beat,
  // so its slot goes one cycle later, from the staging register.
  assign deferred = in_abort & (held_index_r == INDEX_FIRST) & i_in_last & ~in_zero;

  // ===========================================================================
  // Staging exit and frame close
  // ===========================================================================
  logic             held_exit;
  logic             exit_end;
  logic             close;
  logic             push;
  logic [  LEN_W:0] total_sum;
  logic             total_over;
  logic [LEN_W-1:0] total_len;
  logic             total_runt;
  logic             total_giant;
  logic             final_at_slot;
  logic             late_err;

  assign held_exit = held_valid_r & (held_last_r | in_first | in_cont);
  assign exit_end = held_last_r | in_abort | in_zero_end;
  assign close = held_exit & exit_end;
  assign push = held_exit & ~(exit_end & held_void);

  // A frame past the largest length is a giant at every limit
  assign total_sum = held_base_r + (LEN_W + 1)'(held_count);
  assign total_over = total_sum[LEN_W];
  assign total_len = total_over ? LEN_MAX : total_sum[LEN_W-1:0];
  assign total_runt = total_len < i_runt_limit;
  assign total_giant = total_over | (total_len > i_giant_limit);

  // The slot carried the final length only for frames that ended by their
  // deciding beat
  assign final_at_slot = (held_index_r == INDEX_FIRST) ||
      ((held_index_r == INDEX_SECOND) && held_last_r);

  assign late_err = held_bad_late_r |
      ((in_abort | in_zero_end) & (held_index_r != INDEX_FIRST)) |
      (~final_at_slot & (total_runt | total_giant));

  // ===========================================================================
  // Staging load
  // ===========================================================================
  logic load_first;
  logic load_cont;

  logic [LEN_W:0] held_base_next;

  assign load_first = in_first;
  assign load_cont = in_cont & ~in_zero_end;

  // Bytes before the next beat, held at 2^LEN_W. Every base below it is
  // exact, so the frame total passes LEN_MAX exactly when the frame does,
  // even when its last beat counts no byte.
  assign held_base_next = held_base_r[LEN_W] ? held_base_r : held_base_r + (LEN_W + 1)'(BEAT_BYTES);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_valid_r    <= 1'b0;
      held_last_r     <= 1'b0;
      held_defer_r    <= 1'b0;
      held_index_r    <= '0;
      held_base_r     <= '0;
      held_count_r    <= '0;
      held_bad_r      <= 1'b0;
      held_bad_late_r <= 1'b0;
    end else begin
      if (load_first || load_cont) begin
        held_valid_r <= 1'b1;
        held_last_r  <= i_in_last;
        held_defer_r <= load_first & deferred;
        held_count_r <= in_count;
      end else if (held_exit) begin
        held_valid_r <= 1'b0;
        held_last_r  <= 1'b0;
        held_defer_r <= 1'b0;
      end
      if (load_first) begin
        held_index_r    <= INDEX_FIRST;
        held_base_r     <= '0;
        held_bad_r      <= in_bad;
        held_bad_late_r <= 1'b0;
      end else if (load_cont) begin
        held_index_r    <= in_index;
        held_base_r     <= held_base_next;
        held_bad_r      <= held_bad_r | in_bad;
        held_bad_late_r <= held_bad_late_r | (in_bad & (in_index == INDEX_LATER));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (load_first) begin
      held_sb_r <= i_in_sb;
    end
    if (load_first || load_cont) begin
      held_data_r <= i_in_data;
    end
  end

  // ===========================================================================
  // Slot selection
  // ===========================================================================
  logic                        slot_pair;
  logic                        slot_held;
  logic                        slot_single;
  logic                        frame_slot;
  logic      [WIN_COUNT_W-1:0] slot_bytes;
  logic                        slot_final;
  logic      [     HALF_W-1:0] win_low;
  logic      [     HALF_W-1:0] win_high;
  rx_flags_t                   slot_flags;
  sideband_t                   slot_sb;

  assign slot_pair = in_cont & (in_index == INDEX_SECOND) & ~in_zero_end;
  assign slot_held = ((in_abort | in_zero_end) & (held_index_r == INDEX_FIRST) & ~held_void) |
      held_defer_r;
  assign slot_single = in_first & i_in_last & ~in_zero & ~deferred;
  assign frame_slot = slot_pair | slot_held | slot_single;

  always_comb begin
    // Window halves
    if (slot_single) begin
      win_low = i_in_data & bytes_of(in_mask);
    end else if (slot_held) begin
      win_low = held_data_r & bytes_of(held_mask);
    end else begin
      win_low = held_data_r;
    end
    if (slot_pair) begin
      win_high = i_in_last ? i_in_data & bytes_of(in_mask) : i_in_data;
    end else begin
      win_high = '0;
    end

    // Length known at the slot
    if (slot_pair) begin
      slot_bytes = WIN_COUNT_W'(BEAT_BYTES) + (i_in_last ? WIN_COUNT_W'(in_count) :
          WIN_COUNT_W'(BEAT_BYTES));
      slot_final = i_in_last;
    end else if (slot_held) begin
      slot_bytes = WIN_COUNT_W'(held_count);
      slot_final = 1'b1;
    end else begin
      slot_bytes = WIN_COUNT_W'(in_count);
      slot_final = 1'b1;
    end

    // Early errors
    slot_sb = slot_single ? i_in_sb : held_sb_r;
    slot_flags = '0;
    slot_flags.sb_err = slot_sb.err;
    slot_flags.runt = slot_final && (LEN_W'(slot_bytes) < i_runt_limit);
    slot_flags.giant = slot_final && (LEN_W'(slot_bytes) > i_giant_limit);
    if (slot_pair) begin
      slot_flags.bad_keep = held_bad_r | in_bad;
    end else if (slot_held) begin
      slot_flags.bad_keep = held_bad_r | in_abort | in_zero_end;
    end else begin
      slot_flags.bad_keep = in_bad;
    end
  end

  // ===========================================================================
  // Maintenance buffer
  // ===========================================================================
  // A taken request waits here for a cycle with no frame slot. A long one
  // also needs the next two cycles empty, so it goes only while the input is
  // closed (no beat now or in the next cycle) and no deferred slot is due,
  // and no request follows it for two cycles.
  logic               maint_valid_r;
  logic               maint_long_r;
  maint_t             maint_r;
  logic   [GAP_W-1:0] gap_r;
  logic               maint_issue;
  logic               long_room;

  assign long_room   = i_port_closed & ~deferred;
  assign maint_issue = maint_valid_r & ~frame_slot & (gap_r == '0) & (~maint_long_r | long_room);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      maint_valid_r <= 1'b0;
      maint_long_r  <= 1'b0;
      gap_r         <= '0;
    end else begin
      if (i_maint_take) begin
        maint_valid_r <= 1'b1;
        maint_long_r  <= i_maint_long;
      end else if (maint_issue) begin
        maint_valid_r <= 1'b0;
        maint_long_r  <= 1'b0;
      end
      if (maint_issue && maint_long_r) begin
        gap_r <= GAP_W'(LONG_GAP);
      end else if (gap_r != '0) begin
        gap_r <= gap_r - 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_maint_take) begin
      maint_r <= i_maint;
    end
  end

  assign o_maint_held  = maint_valid_r;
  assign o_maint_long  = maint_valid_r & maint_long_r;
  assign o_maint_issue = maint_issue;

  // ===========================================================================
  // Slot register
  // ===========================================================================
  rx_slot_t             slot_r;
  logic                 slot_long_r;
  logic     [TAG_W-1:0] tag_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_r.kind <= SLOT_EMPTY;
      slot_long_r <= 1'b0;
      tag_r       <= '0;
    end else begin
      slot_long_r <= 1'b0;
      if (frame_slot) begin
        slot_r.kind <= SLOT_FRAME;
        tag_r       <= tag_r + 1'b1;
      end else if (maint_issue) begin
        slot_r.kind <= SLOT_MAINT;
        slot_long_r <= maint_long_r;
      end else begin
        slot_r.kind <= SLOT_EMPTY;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (maint_issue) begin
      slot_r.maint <= maint_r;
    end
    if (frame_slot) begin
      slot_r.window    <= {win_high, win_low};
      slot_r.win_bytes <= slot_bytes;
      slot_r.sb        <= slot_sb;
      slot_r.rx_len    <= LEN_W'(slot_bytes);
      slot_r.len_final <= slot_final;
      slot_r.rx        <= slot_flags;
      slot_r.tag       <= tag_r;
    end
  end

  assign o_slot      = slot_r;
  assign o_slot_long = slot_long_r;

  // ===========================================================================
  // Delay line write
  // ===========================================================================
  logic     dl_push_r;
  dl_beat_t dl_beat_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dl_push_r <= 1'b0;
    end else begin
      dl_push_r <= push;
    end
  end

  // Delay line keep is normalized: full before the last beat, and on the
  // last beat the received length from byte 0 up.
  always_ff @(posedge i_clk) begin
    if (push) begin
      dl_beat_r.data     <= held_data_r;
      dl_beat_r.keep     <= exit_end ? held_mask : '1;
      dl_beat_r.last     <= exit_end;
      dl_beat_r.late_err <= exit_end & late_err;
    end
  end

  assign o_dl_push = dl_push_r;
  assign o_dl_beat = dl_beat_r;

  // ===========================================================================
  // Events
  // ===========================================================================
  frame_events_t events_nxt;
  frame_events_t events_r;
  logic          counted;

  assign counted = close & ~held_void;

  always_comb begin
    events_nxt              = '0;
    events_nxt.rx_frame     = counted;
    events_nxt.rx_sb_err    = counted & held_sb_r.err;
    events_nxt.rx_runt      = close & (held_void | total_runt);
    events_nxt.rx_giant     = counted & total_giant;
    events_nxt.rx_bad_keep  = counted & (held_bad_r | in_zero_end);
    events_nxt.rx_sof_abort = counted & in_abort;
    events_nxt.rx_discard   = in_discard;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      events_r <= '0;
    end else begin
      events_r <= events_nxt;
    end
  end

  assign o_events     = events_r;
  assign o_held_valid = held_valid_r;
  assign o_void_close = close & held_void;
  assign o_defer      = deferred;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  logic [TAG_W-1:0] last_tag_r;
  logic             tag_seen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag_seen_r <= 1'b0;
      last_tag_r <= '0;
    end else if (slot_r.kind == SLOT_FRAME) begin
      tag_seen_r <= 1'b1;
      last_tag_r <= slot_r.tag;
    end
  end

  a_one_slot_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {slot_pair, slot_held, slot_single, maint_issue}
  ))
  else $error("mi_rx_frame: two slots claim one cycle");

  a_maint_one_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_maint_take |-> !maint_valid_r)
  else $error("mi_rx_frame: maintenance request taken over a held one");

  a_long_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      maint_issue && maint_long_r |=> i_port_closed)
  else $error("mi_rx_frame: input open behind a long maintenance slot");

  a_defer_hole :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) held_defer_r |-> !i_in_valid)
  else $error("mi_rx_frame: beat arrived behind a deferred slot");

  a_defer_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) held_defer_r |-> held_last_r)
  else $error("mi_rx_frame: deferred slot for an open frame");

  a_tag_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      slot_r.kind == SLOT_FRAME && tag_seen_r |-> slot_r.tag == last_tag_r + 1'b1)
  else $error("mi_rx_frame: frame tag out of order");

  a_long_gap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      slot_long_r |=> slot_r.kind == SLOT_EMPTY ##1 slot_r.kind == SLOT_EMPTY)
  else $error("mi_rx_frame: long maintenance slot not followed by two empty cycles");

  a_slot_len_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      slot_r.kind == SLOT_FRAME |-> slot_r.win_bytes != '0 &&
      32'(slot_r.win_bytes) <= WIN_BYTES && 32'(slot_r.rx_len) == 32'(slot_r.win_bytes))
  else $error("mi_rx_frame: slot length out of range");

  a_push_keep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_dl_push |-> (o_dl_beat.last ? ~|(o_dl_beat.keep[KEEP_W-1:1] & ~o_dl_beat.keep[KEEP_W-2:0]) :
      &o_dl_beat.keep))
  else $error("mi_rx_frame: delay line keep not normalized");

endmodule
