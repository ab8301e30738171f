// ============================================================================
// tb_test_fill.svh : report FIFO, delay line and header results filled
// ============================================================================
// Included in the body of class tb_test.

  localparam int FILL_REPORT_FRAMES = 16;
  localparam int FILL_PACE = 64;
  localparam int FILL_SETTLE = 256;
  localparam int FILL_QUEUE = 4;
  localparam int FILL_GROUP = 8;

  // Storage behind the report FIFO, in beats, and the delay line
  localparam int FILL_REPORT_PATH = 2;
  localparam int FILL_DEPARSER_BEATS = 54;
  localparam int FILL_DEPARSER_RESULTS = 11;

  // ==========================================================================
  // Report FIFO
  // ==========================================================================
  // The report port is held not ready while frames that each raise a report
  // arrive one at a time. Tokens are plentiful and reports are enabled, so
  // every report that finds the FIFO full is dropped and counted as such.
  // Nothing leaves while the port is held, and the reports arrive far more
  // than 16 cycles apart, so a report of b beats is placed exactly when the
  // beats placed before it and b together are at most RPT_FIFO_BEATS + 2,
  // the two being the output slice. A shorter report can still be placed
  // after a drop. The reports that leave when the port is released are the
  // placed ones, in order.
  task fill_drop_counts(output bit [31:0] sent, output bit [31:0] token, output bit [31:0] full,
                        output bit [31:0] off);
    reg_read(REG_RPT_SENT, sent, 1'b0);
    reg_read(REG_RPT_DROP_TOKEN, token, 1'b0);
    reg_read(REG_RPT_DROP_FULL, full, 1'b0);
    reg_read(REG_RPT_DROP_OFF, off, 1'b0);
  endtask

  task fill_report_fifo(int first);
    bit [31:0]   sent_base;
    bit [31:0]   token_base;
    bit [31:0]   full_base;
    bit [31:0]   off_base;
    bit [31:0]   sent;
    bit [31:0]   token;
    bit [31:0]   full;
    bit [31:0]   off;
    int unsigned raised = 0;
    int unsigned held = 0;
    int unsigned placed_beats = 0;
    int unsigned expected_sent = 0;
    int unsigned beats;
    int unsigned dropped;
    int unsigned skipped;
    int unsigned checked;
    int unsigned first_bytes[$];

    begin_report_subset();
    fill_drop_counts(sent_base, token_base, full_base, off_base);
    env.col.ready_pct = 0;
    for (int i = first; i < first + FILL_REPORT_FRAMES && !stop_request; i++) begin
      tb_frame frame = make_frame(i);
      env.tm.push(frame);
      wait_quiet(FILL_PACE);
      raised += 32'(frame.exp_report);
      if (frame.exp_report && first_bytes.size() < 2) begin
        first_bytes.push_back(frame.exp_rpt.size());
      end
      if (frame.exp_report) begin
        beats = (frame.exp_rpt.size() + BUS_BYTES - 1) / BUS_BYTES;
        if (placed_beats + beats <= mi_pkg::RPT_FIFO_BEATS + FILL_REPORT_PATH) begin
          placed_beats += beats;
          expected_sent++;
        end
      end
      fill_drop_counts(sent, token, full, off);
      sent -= sent_base;
      full -= full_base;
      if (token != token_base || off != off_base) begin
        tb_error($sformatf("report FIFO: %0d token and %0d disabled drops counted",
                           token - token_base, off - off_base));
      end
      if (sent + full != raised) begin
        tb_error($sformatf("report FIFO: %0d placed and %0d dropped of %0d reports raised",
                           sent, full, raised));
      end
      if (sent != expected_sent) begin
        tb_error($sformatf(
                 "report FIFO: %0d reports placed, not %0d of %0d beats (FIFO of %0d beats)", sent,
                 expected_sent, placed_beats, mi_pkg::RPT_FIFO_BEATS));
      end
      if (full != 0 && held == 0) begin
        held = sent;
      end
    end
    $display("MEASURE fill report_fifo raised=%0d placed=%0d beats=%0d dropped_full=%0d depth=%0d peak=%0d",
             raised, sent, placed_beats, full, mi_pkg::RPT_FIFO_BEATS,
             env.cover_points.fill_peak[tb_cover::FILL_REPORTS]);
    $display("MEASURE fill report_fifo first_drop_after=%0d first_report_bytes=%0d,%0d", held,
             first_bytes.size() > 0 ? first_bytes[0] : 0,
             first_bytes.size() > 1 ? first_bytes[1] : 0);
    if (held == 0) begin
      tb_error("report FIFO: no report was dropped while the report port was held");
    end
    fill_require(tb_cover::FILL_REPORTS, 0, "report FIFO");

    // The oldest reports leave, so none is skipped before the last match
    skipped = env.reports_skipped;
    checked = env.reports_checked;
    env.col.ready_pct = 100;
    wait_quiet();
    if (env.reports_skipped != skipped || env.reports_checked - checked != sent) begin
      tb_error($sformatf("report FIFO: %0d reports left after %0d skipped, %0d placed",
                         env.reports_checked - checked, env.reports_skipped - skipped, sent));
    end
    end_report_subset(1, dropped);
    if (dropped != full) begin
      tb_error($sformatf("report FIFO: %0d reports never left, %0d counted as FIFO full",
                         dropped, full));
    end
  endtask

  // ==========================================================================
  // Delay line and header-result FIFO
  // ==========================================================================
  // The output is held not ready while frames of one kind, cycled from the
  // file, arrive back to back. No beat leaves, so the delay line holds every
  // beat taken and every frame started still has its header result. With no
  // maintenance, o_s_tready must stay high until DL_BEATS beats or
  // HRF_DEPTH frames have been taken, and the input must then hold the
  // frames off with no more than DL_BEATS + 54 beats and HRF_DEPTH + 11
  // frames taken. Once the input is held off, the beats that count against
  // the delay line, which are the ones in it and the newest beat of a frame
  // held off in its middle, must number DL_BEATS, or else the header-result
  // FIFO must hold HRF_DEPTH results. The output is then released, the
  // frames already complete must leave back to back, and every frame is
  // checked.
  task fill_input(string what, int first, output longint beats, output int frames,
                  output bit line_full);
    longint beat_base;
    int     frame_base;
    longint out_base;
    longint prev_beats = 0;
    int     prev_frames = 0;
    int     idle = 0;
    int     next = 0;
    int     checked;
    int     backlog;
    int     idle_out = 0;
    int     line_count;
    int     result_count;
    bit     waiting;
    bit     results_full;

    wait_quiet();
    checked            = int'(env.frames_checked);
    env.mac.ready_pct  = 0;
    env.tm.gap_in_pct  = 0;
    env.tm.gap_out_pct = 0;
    wait_cycles(2);
    beat_base  = env.tm.beats_accepted;
    frame_base = env.tm.next_index;
    out_base   = env.mac.beats;
    env.cover_points.fill_peak[tb_cover::FILL_DELAY_LINE] = 0;
    env.cover_points.fill_peak[tb_cover::FILL_HEADER_RESULTS] = 0;
    while (!stop_request) begin
      while (env.tm.queue.size() < FILL_QUEUE) begin
        env.tm.push(make_frame(first + next % FILL_GROUP));
        next++;
      end
      @(tick);
      beats  = env.tm.beats_accepted - beat_base;
      frames = env.tm.next_index - frame_base;
      if (!input_ready && prev_beats < longint'(mi_pkg::DL_BEATS) &&
          prev_frames < mi_pkg::HRF_DEPTH) begin
        tb_error($sformatf("%s: o_s_tready low with %0d beats and %0d frames taken", what,
                           prev_beats, prev_frames));
      end
      idle        = (beats == prev_beats) ? idle + 1 : 0;
      prev_beats  = beats;
      prev_frames = frames;
      if (idle >= FILL_SETTLE) break;
    end
    waiting      = env.tm.open != null;
    line_count   = env.cover_points.fill_now[tb_cover::FILL_DELAY_LINE];
    result_count = env.cover_points.fill_now[tb_cover::FILL_HEADER_RESULTS];
    line_full    = line_count + int'(waiting) == mi_pkg::DL_BEATS;
    results_full = !waiting && result_count == mi_pkg::HRF_DEPTH;
    $display("MEASURE fill %s beats=%0d frames=%0d mid_frame=%0d dl_peak=%0d hrf_peak=%0d", what,
             beats, frames, waiting, env.cover_points.fill_peak[tb_cover::FILL_DELAY_LINE],
             env.cover_points.fill_peak[tb_cover::FILL_HEADER_RESULTS]);
    $display("MEASURE fill %s dl_used=%0d hrf_used=%0d", what, line_count, result_count);
    if (beats - longint'(mi_pkg::DL_BEATS) > longint'(FILL_DEPARSER_BEATS) ||
        frames > mi_pkg::HRF_DEPTH + FILL_DEPARSER_RESULTS) begin
      tb_error($sformatf("%s: %0d beats and %0d frames taken with the output held", what, beats,
                         frames));
    end
    if (!line_full && !results_full) begin
      tb_error($sformatf("%s: input held off with %0d beats in the delay line%s and %0d results",
                         what, line_count, waiting ? " and one waiting" : "", result_count));
    end
    if (env.mac.beats != out_base) begin
      tb_error($sformatf("%s: %0d output beats taken while the output was held", what,
                         env.mac.beats - out_base));
    end
    if (input_ready) begin
      tb_error($sformatf("%s: o_s_tready high with no beat taken for %0d cycles", what,
                         FILL_SETTLE));
    end

    // Every frame the model has already finished is waiting in the block, so
    // its beats must leave with no idle cycle between them
    backlog = 0;
    foreach (env.expect_out[i]) begin
      backlog += (env.expect_out[i].exp_bytes.size() + BUS_BYTES - 1) / BUS_BYTES;
    end
    env.mac.ready_pct = 100;
    while (env.mac.beats - out_base < longint'(backlog) && !stop_request) begin
      @(tick);
      idle_out += int'(!env.mac.prev_valid);
    end
    $display("MEASURE fill %s backlog_beats=%0d idle_cycles=%0d", what, backlog, idle_out);
    if (idle_out != 0) begin
      tb_error($sformatf("%s: %0d idle output cycles within the %0d beats waiting", what,
                         idle_out, backlog));
    end
    wait_quiet();
    if (int'(env.frames_checked) - checked != next) begin
      tb_error($sformatf("%s: %0d of %0d frames checked after the release", what,
                         int'(env.frames_checked) - checked, next));
    end
  endtask

  // Input held off with fewer than HRF_DEPTH frames started, which only a
  // full delay line explains
  function void fill_line_full(string what, longint beats, int frames, bit line_full);
    if (beats < longint'(mi_pkg::DL_BEATS) || frames >= mi_pkg::HRF_DEPTH || !line_full) begin
      tb_error($sformatf("%s: input held off at %0d beats and %0d frames, delay line %sfull",
                         what, beats, frames, line_full ? "" : "not "));
    end
  endfunction

  function void fill_require(tb_cover::fill_fifo_e fifo, int reached, string what);
    if (env.cover_points.fill_reached[fifo] == reached) begin
      tb_error($sformatf("%s: the used count never reached the depth", what));
    end
  endfunction

  // ==========================================================================
  // Test
  // ==========================================================================
  // Nine-beat frames fill the delay line with far fewer than HRF_DEPTH frames
  // started, and the input is held off in the middle of a frame. Two-beat
  // frames do the same, but here the input is held off between frames. One-beat
  // frames fill the header results as the delay line fills, and the two
  // limits coincide when DL_BEATS equals HRF_DEPTH. The used counts of the
  // delay line and the header-result FIFO must reach their depths in the last
  // two phases. The first two phases must stop inside and between frames, so
  // that both cases of the hold-off rule are met.
  task test_fill();
    longint beats;
    int     frames;
    int     reached;
    bit     line_full;
    standard_setup("fill");
    load_watch_program();
    configure_watch(32'hFFFF_FFFF, 255);

    fill_report_fifo(0);

    fill_input("nine_beat_frames", int'(tb_meta(-1, "long_first", 0)), beats, frames, line_full);
    fill_line_full("nine_beat_frames", beats, frames, line_full);
    if (beats % 9 == 0) begin
      tb_error("nine_beat_frames: input held off between frames, not inside one");
    end

    reached = env.cover_points.fill_reached[tb_cover::FILL_DELAY_LINE];
    fill_input("two_beat_frames", int'(tb_meta(-1, "pair_first", 0)), beats, frames, line_full);
    fill_line_full("two_beat_frames", beats, frames, line_full);
    if (beats % 2 != 0) begin
      tb_error("two_beat_frames: input held off inside a frame, not between frames");
    end
    fill_require(tb_cover::FILL_DELAY_LINE, reached, "delay line");

    reached = env.cover_points.fill_reached[tb_cover::FILL_HEADER_RESULTS];
    fill_input("one_beat_frames", int'(tb_meta(-1, "single_first", 0)), beats, frames, line_full);
    if (frames < mi_pkg::HRF_DEPTH) begin
      tb_error($sformatf("one_beat_frames: input held off at %0d frames", frames));
    end
    fill_require(tb_cover::FILL_HEADER_RESULTS, reached, "header-result FIFO");
    finish();
  endtask
