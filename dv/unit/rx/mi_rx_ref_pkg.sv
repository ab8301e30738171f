// =============================================================================
// mi_rx_ref_pkg.sv : transaction reference of the receive unit
// =============================================================================

package mi_rx_ref_pkg;

  import mi_pkg::*;

  // ===========================================================================
  // Event fields checked by the testbench
  // ===========================================================================
  typedef enum int {
    EV_FRAME     = 0,
    EV_SB_ERR    = 1,
    EV_RUNT      = 2,
    EV_GIANT     = 3,
    EV_BAD_KEEP  = 4,
    EV_SOF_ABORT = 5,
    EV_DISCARD   = 6
  } event_e;

  localparam int NUM_EVENTS = 7;

  // Frame end causes
  typedef enum int {
    END_TLAST,
    END_ABORT,
    END_EMPTY
  } end_e;

  typedef struct {
    logic [DATA_W-1:0] data;
    logic [KEEP_W-1:0] keep;
    bit                last;
  } beat_t;

  function automatic int keep_bytes(input logic [KEEP_W-1:0] keep);
    int count = 0;
    for (int i = 0; i < KEEP_W; i++) begin
      count += int'(keep[i]);
    end
    return count;
  endfunction

  // Well formed: full before the last beat, a run from byte 0 on the last
  function automatic bit keep_malformed(input logic [KEEP_W-1:0] keep, input bit last);
    int count;
    if (!last) begin
      return keep != '1;
    end
    count = keep_bytes(keep);
    if (count == 0) begin
      return 1'b1;
    end
    for (int i = 0; i < KEEP_W; i++) begin
      if (keep[i] != (i < count)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic logic [KEEP_W-1:0] first_bytes(input int count);
    logic [KEEP_W-1:0] mask = '0;
    for (int i = 0; i < KEEP_W; i++) begin
      mask[i] = (i < count);
    end
    return mask;
  endfunction

  // ===========================================================================
  // Reference
  // ===========================================================================
  class mi_rx_ref;
    // Limits in force
    int          runt_limit;
    int          giant_limit;

    // Frame being received
    bit          open;
    beat_t       beats             [         $];
    sideband_t   sb;
    bit          slot_issued;
    bit          any_bad;
    bit          late_bad;

    // Expectations
    rx_slot_t    slot_at[longint];
    dl_beat_t    dl_words          [         $];
    longint      events            [NUM_EVENTS] [$];
    int unsigned tag;

    // Side information for the flow-control checks
    longint      special_at        [         $];
    int          frames_started;
    int          slots_issued;

    // Case counters
    int unsigned count_abort_early;
    int unsigned count_abort_late;
    int unsigned count_special;
    int unsigned count_empty;
    int unsigned count_zero_end;
    int unsigned count_bad_early;
    int unsigned count_bad_late;
    int unsigned count_giant;
    int unsigned count_oversize;
    int unsigned count_runt;
    int unsigned count_sb_err;
    int unsigned count_frames;
    int unsigned count_discard;

    function new();
      runt_limit  = RUNT_RESET;
      giant_limit = GIANT_RESET;
      reset();
    endfunction

    // A reset loses the open frame and every expectation not yet met
    function void reset();
      open = 0;
      beats.delete();
      slot_at.delete();
      dl_words.delete();
      for (int i = 0; i < NUM_EVENTS; i++) begin
        events[i].delete();
      end
      special_at.delete();
      tag            = 0;
      frames_started = 0;
      runt_limit     = RUNT_RESET;
      giant_limit    = GIANT_RESET;
    endfunction

    function void note_event(input event_e kind, input longint cycle);
      events[kind].push_back(cycle);
    endfunction

    // Frame bytes as the received-length rule counts them, before and after
    // the saturation
    function longint true_length();
      return (longint'(beats.size()) - 1) * BEAT_BYTES + longint'(keep_bytes(beats[$].keep));
    endfunction

    function int frame_length();
      longint length;
      length = true_length();
      return (length > (1 << LEN_W) - 1) ? (1 << LEN_W) - 1 : int'(length);
    endfunction

    // A saturated length is a giant at every limit
    function bit is_giant(input int length);
      return length > giant_limit || true_length() > (1 << LEN_W) - 1;
    endfunction

    // ------------------------------------------------------------------------
    // Header slot
    // ------------------------------------------------------------------------
    function void issue_slot(input longint cycle, input bit final_length, input bit aborted,
                             input bit empty_last);
      rx_slot_t slot;
      int       length;
      int       window_bytes;

      slot      = '0;
      slot.kind = SLOT_FRAME;
      slot.sb   = sb;
      if (final_length) begin
        length = frame_length();
      end else begin
        length = WIN_BYTES;
      end
      window_bytes = (length > WIN_BYTES) ? WIN_BYTES : length;
      for (int i = 0; i < window_bytes; i++) begin
        slot.window[8*i+:8] = beats[i/BEAT_BYTES].data[8*(i%BEAT_BYTES)+:8];
      end
      slot.win_bytes   = window_bytes[$bits(slot.win_bytes)-1:0];
      slot.rx_len      = LEN_W'(length);
      slot.len_final   = final_length;
      slot.rx.sb_err   = sb.err;
      slot.rx.runt     = final_length && (length < runt_limit);
      slot.rx.giant    = final_length && is_giant(length);
      slot.rx.bad_keep = aborted || empty_last;
      for (int i = 0; i < beats.size() && i < WIN_BEATS; i++) begin
        if (keep_malformed(beats[i].keep, beats[i].last)) begin
          slot.rx.bad_keep = 1'b1;
        end
      end
      slot.tag = 16'(tag);
      tag++;
      slots_issued++;
      if (slot_at.exists(cycle)) begin
        $error("mi_rx_ref: two frame slots expected in cycle %0d", cycle);
      end
      slot_at[cycle] = slot;
      slot_issued    = 1'b1;
      if (slot.rx.bad_keep) begin
        count_bad_early++;
      end
    endfunction

    // ------------------------------------------------------------------------
    // Delay line words
    // ------------------------------------------------------------------------
    function void emit_word(input int index, input bit last, input bit late_err);
      dl_beat_t word;
      word.data     = beats[index].data;
      word.keep     = last ? first_bytes(keep_bytes(beats[index].keep)) : '1;
      word.last     = last;
      word.late_err = late_err;
      dl_words.push_back(word);
    endfunction

    // ------------------------------------------------------------------------
    // Frame end
    // ------------------------------------------------------------------------
    function void end_frame(input longint cycle, input end_e how, input bit deferred);
      int length;
      bit runt;
      bit giant;
      bit late;
      bit slot_before_end;

      open   = 1'b0;
      if (how == END_ABORT) begin
        beats[$].keep = '1;
      end
      length = frame_length();

      // A frame left with one empty beat is dropped whole
      if (beats.size() == 1 && keep_bytes(beats[0].keep) == 0) begin
        note_event(EV_RUNT, cycle);
        frames_started--;
        count_empty++;
        beats.delete();
        return;
      end

      slot_before_end = slot_issued;
      if (!slot_issued) begin
        issue_slot(cycle + longint'(RX_LAT) + (deferred ? 1 : 0), 1'b1, how == END_ABORT,
                   how == END_EMPTY);
      end

      runt = length < runt_limit;
      giant = is_giant(length);
      late  = late_bad || (slot_before_end && (runt || giant || how == END_ABORT)) ||
          (how == END_EMPTY && beats.size() >= WIN_BEATS);
      emit_word(beats.size() - 1, 1'b1, late);

      note_event(EV_FRAME, cycle);
      count_frames++;
      if (sb.err) begin
        note_event(EV_SB_ERR, cycle);
        count_sb_err++;
      end
      if (runt) begin
        note_event(EV_RUNT, cycle);
        count_runt++;
      end
      if (giant) begin
        note_event(EV_GIANT, cycle);
        count_giant++;
      end
      if (true_length() > (1 << LEN_W) - 1) begin
        count_oversize++;
      end
      if (any_bad || how == END_EMPTY) begin
        note_event(EV_BAD_KEEP, cycle);
      end
      if (how == END_ABORT) begin
        note_event(EV_SOF_ABORT, cycle);
        if (slot_before_end) begin
          count_abort_late++;
        end else begin
          count_abort_early++;
        end
      end
      if (how == END_EMPTY) begin
        count_zero_end++;
      end
      if (late) begin
        count_bad_late++;
      end
      beats.delete();
    endfunction

    // ------------------------------------------------------------------------
    // Accepted beat
    // ------------------------------------------------------------------------
    function void accept(input longint cycle, input logic [DATA_W-1:0] data,
                         input logic [KEEP_W-1:0] keep, input bit last, input bit sof,
                         input sideband_t sideband);
      beat_t beat;
      bit    one_beat_abort;

      beat.data = data;
      beat.keep = keep;
      beat.last = last;

      if (sof) begin
        one_beat_abort = open && beats.size() == 1;
        if (open) begin
          end_frame(cycle, END_ABORT, 1'b0);
        end
        open        = 1'b1;
        sb          = sideband;
        slot_issued = 1'b0;
        any_bad     = keep_malformed(keep, last);
        late_bad    = 1'b0;
        frames_started++;
        beats.push_back(beat);
        if (last) begin
          if (one_beat_abort && keep != '0) begin
            special_at.push_back(cycle);
            count_special++;
          end
          end_frame(cycle, END_TLAST, one_beat_abort);
        end
      end else if (open) begin
        if (last && keep == '0) begin
          // The empty beat is dropped and its predecessor ends the frame
          any_bad = 1'b1;
          if (beats.size() >= WIN_BEATS) begin
            late_bad = 1'b1;
          end
          end_frame(cycle, END_EMPTY, 1'b0);
        end else begin
          emit_word(beats.size() - 1, 1'b0, 1'b0);
          beats.push_back(beat);
          if (keep_malformed(keep, last)) begin
            any_bad = 1'b1;
            if (beats.size() > WIN_BEATS) begin
              late_bad = 1'b1;
            end
          end
          if (beats.size() == WIN_BEATS && !last) begin
            issue_slot(cycle + longint'(RX_LAT), 1'b0, 1'b0, 1'b0);
          end
          if (last) begin
            end_frame(cycle, END_TLAST, 1'b0);
          end
        end
      end else begin
        note_event(EV_DISCARD, cycle);
        count_discard++;
      end
    endfunction
  endclass

endpackage
