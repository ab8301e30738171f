// =============================================================================
// tb_span.sv : span edit unit testbench against a byte reference
// =============================================================================

module tb_span;

  localparam int BEAT_BYTES = 128;
  localparam int WORD_BYTES = 4;
  localparam int MAX_WORDS = 12;
  localparam int MAX_DELETE = 255;
  localparam int SPAN_W = 8;
  localparam int OFF_W = 9;
  localparam int HEAD_W = 16;
  localparam int WINDOW_BYTES = 2 * BEAT_BYTES;
  localparam int MAX_FRAME = 1600;
  localparam int BEAT_W = 8 * BEAT_BYTES;
  localparam int COUNT_W = $clog2(BEAT_BYTES + 1);
  localparam int MD_BYTES = MAX_WORDS * WORD_BYTES;
  localparam int PHASE_LIMIT = 200_000;

  // ===========================================================================
  // Clock, reset and watchdog
  // ===========================================================================
  logic        clk;
  logic        rst_n;
  longint      cycle;
  int unsigned cycle_limit;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial cycle_limit = mi_tb_pkg::max_cycles(2_000_000);

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > longint'(cycle_limit)) begin
      $fatal(1, "watchdog: no completion after %0d cycles", cycle);
    end
  end

  // ===========================================================================
  // Unit and its byte-conservation properties
  // ===========================================================================
  logic                  in_valid;
  logic                  in_ready;
  logic [    BEAT_W-1:0] in_data;
  logic [   COUNT_W-1:0] in_bytes;
  logic                  in_last;
  logic                  in_delete;
  logic [     OFF_W-1:0] in_off;
  logic [    SPAN_W-1:0] in_words;
  logic [MD_BYTES*8-1:0] in_md;
  logic [    HEAD_W-1:0] in_head;
  logic                  in_tail;
  logic                  out_valid;
  logic                  out_ready;
  logic [    BEAT_W-1:0] out_data;
  logic [BEAT_BYTES-1:0] out_keep;
  logic                  out_first;
  logic                  out_last;
  logic [    HEAD_W-1:0] out_head;
  logic                  out_tail;

  mi_dep_span #(
      .BEAT_BYTES(BEAT_BYTES),
      .WORD_BYTES(WORD_BYTES),
      .MAX_WORDS (MAX_WORDS),
      .SPAN_W    (SPAN_W),
      .OFF_W     (OFF_W),
      .HEAD_W    (HEAD_W),
      .TAIL_W    (1)
  ) u_dut (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_valid (in_valid),
      .o_ready (in_ready),
      .i_data  (in_data),
      .i_bytes (in_bytes),
      .i_last  (in_last),
      .i_delete(in_delete),
      .i_off   (in_off),
      .i_words (in_words),
      .i_md    (in_md),
      .i_head  (in_head),
      .i_tail  (in_tail),
      .o_valid (out_valid),
      .i_ready (out_ready),
      .o_data  (out_data),
      .o_keep  (out_keep),
      .o_first (out_first),
      .o_last  (out_last),
      .o_head  (out_head),
      .o_tail  (out_tail)
  );

  logic [15:0] track;
  logic [ 5:0] track_md;
  logic [15:0] track_in_pos;
  logic [ 8:0] track_in_off;
  logic        track_in_delete;
  logic [ 7:0] track_in_words;

  mi_dep_span_check #(
      .BEAT_BYTES(BEAT_BYTES),
      .WORD_BYTES(WORD_BYTES),
      .MAX_WORDS (MAX_WORDS),
      .SPAN_W    (SPAN_W),
      .OFF_W     (OFF_W),
      .POS_W     (16)
  ) u_check (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_in_valid (in_valid),
      .i_in_ready (in_ready),
      .i_in_data  (in_data),
      .i_in_bytes (in_bytes),
      .i_in_last  (in_last),
      .i_in_delete(in_delete),
      .i_in_off   (in_off),
      .i_in_words (in_words),
      .i_in_md    (in_md),
      .i_out_valid(out_valid),
      .i_out_ready(out_ready),
      .i_out_data (out_data),
      .i_out_keep (out_keep),
      .i_out_first(out_first),
      .i_out_last (out_last),
      .i_track    (track),
      .i_track_md (track_md),
      .o_in_pos   (track_in_pos),
      .o_in_off   (track_in_off),
      .o_in_delete(track_in_delete),
      .o_in_words (track_in_words)
  );

  // ===========================================================================
  // Frames and the reference
  // ===========================================================================
  // The reference follows the rule directly: D words deleted at offset o,
  // or I words of metadata inserted at o.
  typedef struct {
    byte unsigned          data[$];
    byte unsigned          expect_data[$];
    bit                    delete;
    int                    off;
    int                    words;
    logic [MD_BYTES*8-1:0] md;
    logic [HEAD_W-1:0]     head;
    bit                    tail;
  } span_frame_t;

  mi_tb_pkg::mi_tb_random              rng;
  int                                  errors;
  int                                  printed;
  span_frame_t                         send_q          [$];
  span_frame_t                         expect_q        [$];
  int                                  send_beat;
  int                                  out_pos;
  logic                   [HEAD_W-1:0] next_head;

  int                                  ready_pct;
  int                                  input_pct;

  longint                              frames_out;
  longint                              deleted_frames;
  longint                              inserted_frames;
  longint                              stall_cycles;
  longint                              allowed_stalls;
  longint                              end_counts      [5];

  function automatic void report_error(input string text);
    errors++;
    if (printed < 20) begin
      $display("ERROR cycle %0d: %s", cycle, text);
      printed++;
    end
  endfunction

  function automatic void reference(ref span_frame_t frame);
    frame.expect_data.delete();
    for (int b = 0; b < frame.data.size(); b++) begin
      if (b == frame.off && !frame.delete) begin
        for (int m = 0; m < WORD_BYTES * frame.words; m++) begin
          frame.expect_data.push_back(frame.md[8*m+:8]);
        end
      end
      if (!frame.delete || b < frame.off || b >= frame.off + WORD_BYTES * frame.words) begin
        frame.expect_data.push_back(frame.data[b]);
      end
    end
    if (!frame.delete && frame.off == frame.data.size()) begin
      for (int m = 0; m < WORD_BYTES * frame.words; m++) begin
        frame.expect_data.push_back(frame.md[8*m+:8]);
      end
    end
  endfunction

  // Block end classes: before byte 256, at it, past it, in the tenth beat,
  // and at the last byte of the frame
  function automatic void count_end(input span_frame_t frame);
    int span_end;
    span_end = frame.off + WORD_BYTES * frame.words;
    if (span_end < WINDOW_BYTES) end_counts[0]++;
    if (span_end == WINDOW_BYTES) end_counts[1]++;
    if (span_end > WINDOW_BYTES) end_counts[2]++;
    if (span_end > 9 * BEAT_BYTES) end_counts[3]++;
    if (span_end == frame.data.size()) end_counts[4]++;
  endfunction

  // A deleting frame as a sink sees it: an even offset behind the headers, a
  // whole block and some payload. kind picks where the block ends.
  function automatic span_frame_t new_delete(input int kind);
    span_frame_t frame;
    int          len;
    int          rest;
    frame.delete = 1'b1;
    frame.off    = 2 * int'(rng.below(WINDOW_BYTES / 2 - 10)) + 14;
    unique case (kind)
      0: frame.words = 3 + int'(rng.below((WINDOW_BYTES - frame.off) / WORD_BYTES - 2));
      1: begin
        frame.off   = 4 * int'(rng.below(WINDOW_BYTES / 4 - 4)) + 12;
        frame.words = (WINDOW_BYTES - frame.off) / WORD_BYTES;
      end
      2: frame.words = (WINDOW_BYTES - frame.off) / WORD_BYTES + 1 + int'(rng.below(60));
      3:
      frame.words = MAX_DELETE - int'(rng.below((frame.off + 4 * MAX_DELETE - 9 * BEAT_BYTES) / 4));
      default: frame.words = 1 + int'(rng.below(MAX_DELETE));
    endcase
    if (frame.words < 1) begin
      frame.words = 1;
    end
    if (frame.words > MAX_DELETE) begin
      frame.words = MAX_DELETE;
    end
    rest = rng.chance(20) ? 0 : int'(rng.below(rng.chance(50) ? 40 : 300));
    len  = frame.off + WORD_BYTES * frame.words + rest;
    if (len - WORD_BYTES * frame.words < 1) begin
      len = WORD_BYTES * frame.words + 1;
    end
    for (int b = 0; b < len; b++) begin
      frame.data.push_back(byte'(rng.next()));
    end
    return frame;
  endfunction

  function automatic span_frame_t new_frame(input int pct_delete);
    span_frame_t frame;
    int          len;
    if (rng.chance(pct_delete)) begin
      frame = new_delete(int'(rng.below(5)));
      deleted_frames++;
    end else begin
      len = 1 + int'(rng.below(rng.chance(30) ? MAX_FRAME : 300));
      for (int b = 0; b < len; b++) begin
        frame.data.push_back(byte'(rng.next()));
      end
      frame.delete = rng.chance(5);
      frame.words  = rng.chance(15) ? 0 : 1 + int'(rng.below(MAX_WORDS));
      if (frame.delete) begin
        frame.words = 0;
      end
      frame.off = int'(rng.below(((len < WINDOW_BYTES) ? len : WINDOW_BYTES) + 1));
      if (frame.words != 0) begin
        inserted_frames++;
      end
    end
    frame.md   = rng.bits(MD_BYTES * 8) [MD_BYTES*8-1:0];
    frame.head = next_head;
    frame.tail = rng.chance(10);
    next_head++;
    reference(frame);
    if (frame.delete && frame.words != 0) begin
      count_end(frame);
    end
    return frame;
  endfunction

  // ===========================================================================
  // Driver
  // ===========================================================================
  always_comb begin
    in_data   = '0;
    in_bytes  = '0;
    in_last   = 1'b0;
    in_delete = 1'b0;
    in_off    = '0;
    in_words  = '0;
    in_md     = '0;
    in_head   = '0;
    in_tail   = 1'b0;
    if (send_q.size() != 0) begin
      automatic int base = send_beat * BEAT_BYTES;
      automatic int rest = send_q[0].data.size() - base;
      for (int b = 0; b < BEAT_BYTES && b < rest; b++) begin
        in_data[8*b+:8] = send_q[0].data[base+b];
      end
      in_bytes  = COUNT_W'((rest < BEAT_BYTES) ? rest : BEAT_BYTES);
      in_last   = rest <= BEAT_BYTES;
      in_delete = send_q[0].delete;
      in_off    = OFF_W'(send_q[0].off);
      in_words  = SPAN_W'(send_q[0].words);
      in_md     = send_q[0].md;
      in_head   = send_q[0].head;
      in_tail   = send_q[0].tail;
    end
  end

  logic offer_r;

  assign in_valid = offer_r && send_q.size() != 0 && rst_n;

  always @(posedge clk) begin
    if (!rst_n) begin
      offer_r   <= 1'b0;
      out_ready <= 1'b0;
    end else begin
      if (in_valid && !in_ready) begin
        stall_cycles++;
      end
      if (in_valid && in_ready) begin
        if (in_last) begin
          void'(send_q.pop_front());
          send_beat = 0;
        end else begin
          send_beat++;
        end
      end
      offer_r   <= rng.chance(input_pct);
      out_ready <= rng.chance(ready_pct);
      track     <= 16'(rng.below(MAX_FRAME));
      track_md  <= 6'(rng.below(MD_BYTES));
    end
  end

  // ===========================================================================
  // Monitor
  // ===========================================================================
  always @(posedge clk) begin
    if (rst_n && out_valid && out_ready) begin
      check_beat();
    end
  end

  task automatic check_beat();
    int                    rest;
    int                    count;
    logic [BEAT_BYTES-1:0] keep;
    if (expect_q.size() == 0) begin
      report_error("output beat with no frame expected");
      return;
    end
    rest  = expect_q[0].expect_data.size() - out_pos;
    count = (rest < BEAT_BYTES) ? rest : BEAT_BYTES;
    keep  = (BEAT_BYTES'(1) << count) - 1'b1;
    if (count == BEAT_BYTES) begin
      keep = '1;
    end
    if (out_first != (out_pos == 0) || out_last != (rest <= BEAT_BYTES)) begin
      report_error($sformatf(
                   "frame %0h: first %0b last %0b at byte %0d of %0d",
                   expect_q[0].head,
                   out_first,
                   out_last,
                   out_pos,
                   expect_q[0].expect_data.size()
                   ));
    end
    if (out_keep != keep) begin
      report_error($sformatf(
                   "frame %0h: keep of %0d lanes at byte %0d, %0d expected",
                   expect_q[0].head,
                   $countones(
                       out_keep
                   ),
                   out_pos,
                   count
                   ));
    end
    if (out_head != ((out_pos == 0) ? expect_q[0].head : '0) ||
        out_tail != (out_last && expect_q[0].tail)) begin
      report_error($sformatf("frame %0h: head %0h tail %0b", expect_q[0].head, out_head, out_tail));
    end
    for (int b = 0; b < BEAT_BYTES; b++) begin
      logic [7:0] want;
      want = (b < count) ? expect_q[0].expect_data[out_pos+b] : 8'h00;
      if (out_data[8*b+:8] != want) begin
        report_error($sformatf(
                     "frame %0h (%s %0d words at %0d, %0d bytes): byte %0d is %02h, %02h expected",
                     expect_q[0].head,
                     expect_q[0].delete ? "delete" : "insert",
                     expect_q[0].words,
                     expect_q[0].off,
                     expect_q[0].data.size(),
                     out_pos + b,
                     out_data[8*b+:8],
                     want
                     ));
        break;
      end
    end
    out_pos += BEAT_BYTES;
    if (out_last) begin
      void'(expect_q.pop_front());
      out_pos = 0;
      frames_out++;
    end
  endtask

  // ===========================================================================
  // Phases
  // ===========================================================================
  // With the output always ready, the input waits only for an extra or flush
  // beat that no deleting frame can start beside.
  function automatic longint stalls_expected(input span_frame_t frames[$]);
    longint count;
    count = 0;
    for (int f = 0; f < frames.size(); f++) begin
      int out_beats;
      int in_beats;
      bit flush;
      bit overlap;
      in_beats  = (frames[f].data.size() + BEAT_BYTES - 1) / BEAT_BYTES;
      out_beats = (frames[f].expect_data.size() + BEAT_BYTES - 1) / BEAT_BYTES;
      if (frames[f].delete && frames[f].words != 0) begin
        flush = out_beats + (frames[f].words * WORD_BYTES) / BEAT_BYTES == in_beats;
      end else begin
        flush = out_beats > in_beats;
      end
      overlap = f + 1 < frames.size() && frames[f+1].delete && frames[f+1].words != 0;
      if (flush && f + 1 < frames.size() && !overlap) begin
        count++;
      end
    end
    return count;
  endfunction

  task automatic run_phase(input string name, input int count, input int pct_delete,
                           input int ready, input int offer, input bit check_rate);
    span_frame_t frames        [$];
    longint      start;
    longint      stalls_before;
    ready_pct = ready;
    input_pct = offer;
    for (int f = 0; f < count; f++) begin
      frames.push_back(new_frame(pct_delete));
    end
    foreach (frames[f]) begin
      send_q.push_back(frames[f]);
      expect_q.push_back(frames[f]);
    end
    start         = cycle;
    stalls_before = stall_cycles;
    while (expect_q.size() != 0) begin
      @(posedge clk);
      if (cycle - start > longint'(PHASE_LIMIT)) begin
        report_error($sformatf("%s: %0d frames still expected", name, expect_q.size()));
        return;
      end
    end
    if (check_rate) begin
      allowed_stalls = stalls_expected(frames);
      if (stall_cycles - stalls_before != allowed_stalls) begin
        report_error($sformatf(
                     "%s: input waited %0d cycles, %0d expected",
                     name,
                     stall_cycles - stalls_before,
                     allowed_stalls
                     ));
      end
    end
    $display("phase %-12s done at cycle %0d, %0d frames out", name, cycle, frames_out);
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================
  string mode;

  initial begin
    rng       = new(mi_tb_pkg::run_seed());
    rst_n     = 1'b0;
    send_beat = 0;
    out_pos   = 0;
    next_head = 16'h0001;
    if (!$value$plusargs("mode=%s", mode)) begin
      mode = "random";
    end
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    case (mode)
      "random": begin
        run_phase("smooth", 2000, 50, 100, 100, 1'b0);
        run_phase("backpressure", 2000, 50, 60, 90, 1'b0);
        run_phase("sparse", 1000, 50, 90, 30, 1'b0);
      end
      "fullrate": begin
        run_phase("delete_only", 1500, 100, 100, 100, 1'b1);
        run_phase("mixed", 3000, 50, 100, 100, 1'b1);
      end
      default: report_error($sformatf("unknown mode %s", mode));
    endcase
    repeat (10) @(posedge clk);
    if (send_q.size() != 0) begin
      report_error($sformatf("%0d frames not taken", send_q.size()));
    end
    $display("frames %0d, deleted %0d, inserted %0d, input waits %0d", frames_out, deleted_frames,
             inserted_frames, stall_cycles);
    $display(
        "deleted spans ending before 256 %0d, at 256 %0d, past 256 %0d, in the tenth beat %0d, at the last byte %0d",
        end_counts[0], end_counts[1], end_counts[2], end_counts[3], end_counts[4]);
    for (int k = 0; k < 5; k++) begin
      if (end_counts[k] == 0) begin
        report_error($sformatf("no deleted span in end class %0d", k));
      end
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("ERROR: %0d errors", errors);
    end
    $finish;
  end

endmodule
