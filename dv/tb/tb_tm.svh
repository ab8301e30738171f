// ============================================================================
// tb_tm.svh : traffic manager model on the input stream
// ============================================================================

class tb_tm;

  // Frames waiting to be sent, and the one on the bus
  tb_frame                     queue            [$];
  tb_frame                     sending;
  int                          beat;
  int                          gap_left;

  // Bus values for the next cycle
  bit                          valid;
  logic        [ BUS_BITS-1:0] data;
  logic        [BUS_BYTES-1:0] keep;
  bit                          last;
  bit                          sof;
  bit          [         15:0] ig_port;
  bit          [         15:0] eg_port;
  bit          [          5:0] qid;
  bit          [         20:0] enq_depth;
  bit          [         20:0] deq_depth;
  bit          [         47:0] ig_ts;
  bit                          sb_err;

  // Shaping
  int                          gap_in_pct;
  int                          gap_out_pct;
  int                          gap_max;
  bit                          hold;
  bit                          abandon_on_reset;

  // Receive side as the block sees it
  tb_frame                     open;
  tb_frame                     arrived          [$];
  int                          next_index;
  int unsigned                 discarded_beats;
  int unsigned                 discard_pending;
  longint                      last_accept;
  longint                      beats_accepted;

  function new();
    gap_max = 4;
  endfunction

  function bit idle();
    return !valid && sending == null && queue.size() == 0;
  endfunction

  function void push(tb_frame frame);
    queue.push_back(frame);
  endfunction

  // --------------------------------------------------------------------------
  // One clock edge: the bus values of cycle c were valid, ready and rst_n
  // --------------------------------------------------------------------------
  function void step(longint c, bit rst_n, bit ready);
    bit accepted = valid && ready && rst_n;
    if (accepted) begin
      take(c);
      beat++;
      if (beat == sending.beat_data.size()) begin
        sending  = null;
        gap_left = draw_gap(gap_out_pct);
      end else begin
        gap_left = draw_gap(gap_in_pct);
      end
    end
    if (!rst_n) begin
      open            = null;
      discarded_beats = 0;
      discard_pending = 0;
      if (abandon_on_reset && sending != null) begin
        sending = null;
        valid   = 1'b0;
      end
    end
    if (!valid || accepted) begin
      advance(c);
    end
  endfunction

  function int draw_gap(int percent);
    if (percent > 0 && $urandom_range(99) < percent) begin
      return $urandom_range(gap_max, 1);
    end
    return 0;
  endfunction

  // Next bus values, presented in cycle c + 1
  function void advance(longint c);
    valid = 1'b0;
    randomize_sideband();
    if (gap_left > 0) begin
      gap_left--;
      return;
    end
    if (sending == null) begin
      if (hold || queue.size() == 0 || queue[0].not_before > c + 1) begin
        return;
      end
      sending = queue.pop_front();
      beat    = 0;
    end
    valid = 1'b1;
    data  = sending.beat_data[beat];
    keep  = sending.beat_keep[beat];
    last  = sending.ends && (beat == sending.beat_data.size() - 1);
    sof   = !sending.stray && (beat == 0);
    if (sof) begin
      ig_port   = sending.ig_port;
      eg_port   = sending.eg_port;
      qid       = sending.qid;
      enq_depth = sending.enq_depth;
      deq_depth = sending.deq_depth;
      ig_ts     = sending.ig_ts;
      sb_err    = sending.sb_err;
    end
  endfunction

  // Sideband is sampled on the start beat only, so other beats carry noise
  function void randomize_sideband();
    ig_port   = 16'($urandom());
    eg_port   = 16'($urandom());
    qid       = 6'($urandom());
    enq_depth = 21'($urandom());
    deq_depth = 21'($urandom());
    ig_ts     = {16'($urandom()), 32'($urandom())};
    sb_err    = 1'($urandom());
  endfunction

  // --------------------------------------------------------------------------
  // Accepted beat, as the receive rules of the block frame it
  // --------------------------------------------------------------------------
  function void take(longint c);
    last_accept = c;
    beats_accepted++;
    if (sof) begin
      bit single_abort = 1'b0;
      if (open != null) begin
        open.aborted  = 1'b1;
        open.complete = 1'b1;
        if (open.acc_data.size() == 1) begin
          open.decided      = 1'b1;
          open.decide_cycle = c;
          single_abort      = 1'b1;
        end
      end
      open             = sending;
      open.index       = next_index++;
      open.first_cycle = c;
      open.acc_data.delete();
      open.acc_keep.delete();
      open.acc_data.push_back(data);
      open.acc_keep.push_back(keep);
      arrived.push_back(open);
      if (last) begin
        // A one-beat frame behind an aborted one-beat frame gets the next slot
        open.decided      = 1'b1;
        open.decide_cycle = single_abort ? c + 1 : c;
        open.complete     = 1'b1;
        open              = null;
      end
    end else if (open != null) begin
      open.acc_data.push_back(data);
      open.acc_keep.push_back(keep);
      if (open.acc_data.size() == 2) begin
        open.decided      = 1'b1;
        open.decide_cycle = c;
      end
      if (last) begin
        open.complete = 1'b1;
        open          = null;
      end
    end else begin
      discarded_beats++;
      discard_pending++;
    end
  endfunction

endclass
