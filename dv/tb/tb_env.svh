// ============================================================================
// tb_env.svh : environment, scoreboard and measurements
// ============================================================================

class tb_env;

  tb_tm            tm;
  tb_sink          mac;
  tb_sink          col;
  tb_axil          axil;
  tb_cover         cover_points;
  tb_gate          gate;

  // Reset, time and budget
  int              reset_left;
  bit              rst_n_next;
  bit              in_reset;
  longint          reset_start;
  longint          reset_end;
  int              reset_count;
  longint unsigned time_next;
  longint unsigned time_step;
  longint unsigned time_target;
  bit              time_load;
  longint          watchdog_cycles;
  longint          budget_cycles;
  longint          last_progress;
  longint          sweep_end;
  bit              sweep_wait;

  // Frames between arrival and retirement
  tb_frame         to_sample              [$];
  tb_frame         to_model               [$];
  tb_frame         expect_out             [$];
  tb_frame         expect_rpt             [$];
  int unsigned     frames_modeled;
  int unsigned     frames_checked;
  int unsigned     reports_checked;
  int unsigned     frames_lost;

  // Frames held back from the model until a test places its table writes
  bit              hold_frames;
  tb_frame         held                   [$];
  int unsigned     outputs_cut;
  int unsigned     reports_orphaned;
  bit              report_exact;
  bit              report_subset;
  int unsigned     reports_skipped;
  int unsigned     rpt_seq_next           [4];
  int unsigned     skipped_by_collector   [4];

  // Utilization intervals
  int unsigned     interval_pos;
  int unsigned     interval_len;
  int unsigned     intervals_done;
  int unsigned     intervals_sent;
  int unsigned     interval_counts        [$] [LOCAL_PORTS];
  int unsigned     util_interval_reg;

  // Measurements of the current phase
  string           phase;
  int              latency_min;
  int              latency_max;
  int              latency_count;
  longint          out_first_cycle;
  longint          out_last_cycle;
  real             out_bits;
  int unsigned     out_frames;
  int              latency_of_source[int];

  // Output captures
  int unsigned     pcap_frames;
  int unsigned     pcap_reports;
  int              skip_file;
  int              bad_file;
  bit              capture_open;

  function new();
    tm                = new();
    mac               = new("mac", 1'b1, 1'b1);
    col               = new("collector", 1'b0);
    axil              = new();
    cover_points      = new();
    gate              = new();
    time_step         = 3;
    watchdog_cycles   = 40000;
    budget_cycles     = 4000000;
    report_exact      = 1'b1;
    interval_len      = UTIL_DEFAULT;
    util_interval_reg = UTIL_DEFAULT;
    rst_n_next        = 1'b0;
    in_reset          = 1'b1;
    phase             = "none";
    begin_phase("start");
  endfunction

  // --------------------------------------------------------------------------
  // Test controls
  // --------------------------------------------------------------------------
  function void request_reset(int cycles);
    reset_left = cycles;
  endfunction

  // i_time_ns of the next cycle, in place of the usual step
  function void set_time(longint unsigned value);
    time_target = value;
    time_load   = 1'b1;
  endfunction

  // Reset input of the next cycle, decided before the agents step
  function void drive_reset();
    if (reset_left > 0) begin
      reset_left--;
      rst_n_next = 1'b0;
    end else begin
      rst_n_next = 1'b1;
    end
  endfunction

  function bit quiet();
    return tm.idle() && tm.open == null && to_sample.size() == 0 && to_model.size() == 0 &&
        expect_out.size() == 0 && (expect_rpt.size() == 0 || !report_exact) && mac.idle() &&
        col.idle();
  endfunction

  function void begin_phase(string name);
    phase           = name;
    latency_min     = 1 << 30;
    latency_max     = -1;
    latency_count   = 0;
    out_first_cycle = -1;
    out_last_cycle  = -1;
    out_bits        = 0.0;
    out_frames      = 0;
    latency_of_source.delete();
  endfunction

  function real throughput_gbps();
    longint cycles = out_last_cycle - out_first_cycle + 1;
    if (out_first_cycle < 0 || cycles <= 0) begin
      return 0.0;
    end
    return out_bits * CLOCK_MHZ / real'(cycles) / 1000.0;
  endfunction

  function void report_phase();
    if (latency_count == 0) begin
      tb_error($sformatf("phase %s measured no frame", phase));
      return;
    end
    $display("MEASURE phase=%s frames=%0d latency_min=%0d latency_max=%0d throughput_gbps=%0.2f",
             phase, latency_count, latency_min, latency_max, throughput_gbps());
  endfunction

  // --------------------------------------------------------------------------
  // One clock edge, after the agents have taken the values of cycle c
  // --------------------------------------------------------------------------
  function void step(longint c, bit rst_n, bit s_ready, longint unsigned time_now);
    if (tm.last_accept == c || mac.last_accept == c || col.last_accept == c ||
        axil.last_progress == c) begin
      last_progress = c;
    end
    if (c - last_progress > watchdog_cycles) begin
      tb_error($sformatf("watchdog: no transfer for %0d cycles", watchdog_cycles));
      stop_request = 1'b1;
    end
    if (c > budget_cycles) begin
      tb_error($sformatf("cycle budget of %0d exceeded", budget_cycles));
      stop_request = 1'b1;
    end

    if (!rst_n) begin
      if (s_ready) begin
        tb_error("o_s_tready high while i_rst_n is low");
      end
      enter_reset(c);
    end else begin
      if (in_reset) begin
        in_reset   = 1'b0;
        reset_end  = c;
        sweep_wait = 1'b1;
      end
      if (sweep_wait && s_ready) begin
        sweep_wait = 1'b0;
        sweep_end  = c;
      end
      while (tm.arrived.size() > 0) begin
        to_sample.push_back(tm.arrived.pop_front());
      end
      if (tm.discard_pending > 0) begin
        mi_dpi_rx_discard(int'(tm.discard_pending));
        tm.discard_pending = 0;
      end
      sample_frames(c, time_now);

      // Intervals run from the first cycle after reset, in which the units
      // leave reset
      if (c - reset_end >= longint'(RESET_LATENCY)) begin
        end_interval();
      end
      model_frames();
      compare_frames();
      compare_reports();
      apply_writes();
    end

    time_next = time_load ? time_target : time_now + time_step;
    time_load = 1'b0;
  endfunction

  // --------------------------------------------------------------------------
  // Reset: every frame not yet out is lost
  // --------------------------------------------------------------------------
  function void enter_reset(longint c);
    if (in_reset && reset_count > 0) begin
      return;
    end
    compare_frames();
    compare_reports();

    // A report can leave before its frame has fully arrived, so the model has
    // not seen that frame when the reset takes it. A whole output frame cannot.
    if (col.done.size() > 0) begin
      tb_note($sformatf("reset drops %0d reports of frames never modeled", col.done.size()));
      reports_orphaned += col.done.size();
      col.done.delete();
    end
    if (mac.done.size() > 0) begin
      tb_error($sformatf("mac: %0d frames left with no frame expected before the reset",
                         mac.done.size()));
      mac.done.delete();
    end
    frames_lost += to_sample.size() + to_model.size() + expect_out.size();
    while (tm.arrived.size() > 0) begin
      void'(tm.arrived.pop_front());
      frames_lost++;
    end
    to_sample.delete();
    to_model.delete();
    expect_out.delete();
    expect_rpt.delete();
    if (mac.last_cut == c) begin
      outputs_cut++;
    end
    mi_dpi_reset();
    interval_counts.delete();
    interval_pos      = 0;
    interval_len      = UTIL_DEFAULT;
    util_interval_reg = UTIL_DEFAULT;
    intervals_done    = 0;
    intervals_sent    = 0;
    mac.clear_util();
    in_reset    = 1'b1;
    reset_start = c;
    reset_count++;
  endfunction

  // --------------------------------------------------------------------------
  // Egress time and utilization epoch of each frame
  // --------------------------------------------------------------------------
  function void sample_frames(longint c, longint unsigned time_now);
    while (to_sample.size() > 0 && to_sample[0].decided && to_sample[0].sample_cycle() <= c) begin
      tb_frame frame = to_sample.pop_front();
      if (frame.sample_cycle() != c) begin
        tb_error($sformatf("%s: sample cycle %0d missed", frame.describe(), frame.sample_cycle()));
      end
      frame.egress_time = time_now;
      frame.util_epoch  = intervals_done;
      frame.sampled     = 1'b1;
      to_model.push_back(frame);
    end
  endfunction

  function void end_interval();
    interval_pos++;
    if (interval_pos >= interval_len) begin
      interval_counts.push_back(mac.util_count);
      mac.clear_util();
      intervals_done++;
      interval_pos = 0;
      interval_len = (util_interval_reg == 0) ? 1 : util_interval_reg;
    end
  endfunction

  function void apply_writes();
    while (axil.completed.size() > 0) begin
      tb_axil_req req = axil.completed.pop_front();
      cover_points.sample_write(req, cycle, !in_reset && !sweep_wait);
      if (req.resp != RESP_OKAY) begin
        continue;
      end
      if (req.addr == REG_UTIL_INTERVAL) begin
        util_interval_reg = 32'(req.data[23:0]);
      end
      if (!quiet()) begin
        tb_note($sformatf("register 0x%04h written with frames in flight", req.addr));
      end
    end
  endfunction

  // --------------------------------------------------------------------------
  // Model
  // --------------------------------------------------------------------------
  function void model_frames();
    while (to_model.size() > 0 && to_model[0].complete) begin
      tb_frame frame = to_model.pop_front();
      if (hold_frames) begin
        held.push_back(frame);
        continue;
      end
      while (intervals_sent < frame.util_epoch) begin
        int unsigned counts[LOCAL_PORTS];
        counts = interval_counts[0];
        interval_counts.delete(0);
        mi_dpi_util_interval(counts[0], counts[1], counts[2], counts[3], counts[4], counts[5],
                             counts[6], counts[7]);
        intervals_sent++;
      end
      run_model(frame);
    end
  endfunction

  function void run_model(tb_frame frame);
    int flags;
    int length;
    mi_dpi_frame_begin(32'(frame.ig_port), 32'(frame.eg_port), 32'(frame.qid), 32'(frame.enq_depth),
                       32'(frame.deq_depth), 64'(frame.ig_ts), int'(frame.sb_err));
    foreach (frame.acc_data[b]) begin
      int unsigned data[DATA_WORDS];
      int unsigned keep[KEEP_WORDS];
      for (int w = 0; w < DATA_WORDS; w++) begin
        data[w] = frame.acc_data[b][32*w+:32];
      end
      for (int w = 0; w < KEEP_WORDS; w++) begin
        keep[w] = frame.acc_keep[b][32*w+:32];
      end
      mi_dpi_frame_beat(data, keep);
    end
    flags = mi_dpi_frame_end(int'(frame.aborted), frame.egress_time, frame.util_epoch);
    frame.exp_discarded = flags[0];
    frame.exp_err = flags[1];
    frame.exp_report = flags[2];
    frame.exp_reasons = mi_dpi_out_rpt_reasons();
    frame.exp_words = mi_dpi_out_words();
    cover_points.sample_frame(frame, frame.exp_discarded);
    frames_modeled++;
    if (!frame.exp_discarded) begin
      length = mi_dpi_out_len();
      for (int i = 0; i < length; i++) begin
        frame.exp_bytes.push_back(8'(mi_dpi_out_byte(i)));
      end
      expect_out.push_back(frame);
    end
    if (frame.exp_report) begin
      length              = mi_dpi_rpt_len();
      frame.exp_collector = mi_dpi_rpt_collector();
      for (int i = 0; i < length; i++) begin
        frame.exp_rpt.push_back(8'(mi_dpi_rpt_byte(i)));
      end
      expect_rpt.push_back(frame);
    end
  endfunction

  // --------------------------------------------------------------------------
  // Scoreboard
  // --------------------------------------------------------------------------
  function void compare_frames();
    while (mac.done.size() > 0 && expect_out.size() > 0) begin
      tb_out   out = mac.done.pop_front();
      tb_frame frame = expect_out.pop_front();
      int      latency = int'(out.first_valid - frame.first_cycle);
      frames_checked++;
      compare_bytes("frame", frame, out.bytes, frame.exp_bytes);
      if (out.err != frame.exp_err) begin
        tb_error($sformatf("%s: err %0d, model %0d", frame.describe(), out.err, frame.exp_err));
      end
      if (out.eg_port != frame.eg_port || out.qid != frame.qid) begin
        tb_error($sformatf(
                 "%s: eg_port %0d qid %0d, sent %0d and %0d",
                 frame.describe(),
                 out.eg_port,
                 out.qid,
                 frame.eg_port,
                 frame.qid
                 ));
      end

      // Measurements
      latency_of_source[frame.source] = latency;
      latency_count++;
      if (latency < latency_min) latency_min = latency;
      if (latency > latency_max) latency_max = latency;
      if (out_first_cycle < 0) out_first_cycle = out.first_cycle;
      out_last_cycle = out.last_cycle;
      out_bits += real'((out.bytes.size() + 20) * 8);
      out_frames++;

      capture(PCAP_FRAMES, out.bytes, out.last_cycle, frame.excluded || out.err || frame.exp_err);
      if (capture_open && frame.tshark_bad != "") begin
        $fdisplay(bad_file, "%0d %s", pcap_frames, frame.tshark_bad);
      end
    end
    if (mac.done.size() > 0 && to_sample.size() == 0 && to_model.size() == 0 && !hold_frames &&
        held.size() == 0) begin
      tb_error($sformatf("mac: frame of %0d bytes with no frame expected", mac.done[0].bytes.size()
               ));
      void'(mac.done.pop_front());
    end
  endfunction

  function void compare_reports();
    if (report_subset) begin
      compare_report_subset();
      return;
    end
    while (col.done.size() > 0 && expect_rpt.size() > 0 && report_exact) begin
      tb_out   out = col.done.pop_front();
      tb_frame frame = expect_rpt.pop_front();
      reports_checked++;
      compare_bytes("report", frame, out.bytes, frame.exp_rpt);
      if (out.collector != 2'(frame.exp_collector)) begin
        tb_error($sformatf(
                 "%s: report to collector %0d, model %0d",
                 frame.describe(),
                 out.collector,
                 frame.exp_collector
                 ));
      end
      capture(PCAP_REPORTS, out.bytes, out.last_cycle, 1'b0);
    end
    if (!report_exact) begin
      expect_rpt.delete();
      while (col.done.size() > 0) begin
        tb_out out = col.done.pop_front();
        reports_checked++;
        capture(PCAP_REPORTS, out.bytes, out.last_cycle, 1'b0);
      end
    end
    if (report_exact && col.done.size() > 0 && to_sample.size() == 0 && to_model.size() == 0 &&
        !hold_frames && held.size() == 0) begin
      tb_error($sformatf(
               "collector: report of %0d bytes with no report expected", col.done[0].bytes.size()));
      void'(col.done.pop_front());
    end
  endfunction

  // Reports that a bucket or a full FIFO may drop: every report that leaves
  // must be the model's report of a later frame than the one before, with
  // the next sequence number of its collector.
  function void compare_report_subset();
    while (col.done.size() > 0) begin
      tb_out   out = col.done[0];
      tb_frame frame;
      int      match = -1;
      foreach (expect_rpt[j]) begin
        if (report_matches(out, expect_rpt[j])) begin
          match = j;
          break;
        end
      end
      if (match < 0) begin
        if (to_sample.size() > 0 || to_model.size() > 0) begin
          return;
        end
        tb_error($sformatf(
                 "collector: report of %0d bytes matches no report the model expects",
                 out.bytes.size()));
        void'(col.done.pop_front());
        continue;
      end
      repeat (match) skip_report();
      frame = expect_rpt.pop_front();
      void'(col.done.pop_front());
      reports_checked++;
      if (report_sequence(out) != rpt_seq_next[out.collector]) begin
        tb_error($sformatf(
                 "%s: report sequence %0d to collector %0d, %0d expected",
                 frame.describe(),
                 report_sequence(out),
                 out.collector,
                 rpt_seq_next[out.collector]
                 ));
      end
      rpt_seq_next[out.collector] = report_sequence(out) + 1;
      capture(PCAP_REPORTS, out.bytes, out.last_cycle, 1'b0);
    end
  endfunction

  function void skip_report();
    tb_frame frame = expect_rpt.pop_front();
    reports_skipped++;
    skipped_by_collector[frame.exp_collector]++;
  endfunction

  function bit report_matches(tb_out out, tb_frame frame);
    if (out.bytes.size() != frame.exp_rpt.size() || out.collector != 2'(frame.exp_collector)) begin
      return 1'b0;
    end
    foreach (out.bytes[i]) begin
      if ((i < RPT_SEQ_BYTE || i >= RPT_SEQ_BYTE + 4) && out.bytes[i] != frame.exp_rpt[i]) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function int unsigned report_sequence(tb_out out);
    int unsigned value = 0;
    for (int i = 0; i < 4 && RPT_SEQ_BYTE + i < out.bytes.size(); i++) begin
      value = (value << 8) | 32'(out.bytes[RPT_SEQ_BYTE+i]);
    end
    return value;
  endfunction

  function void compare_bytes(string what, tb_frame frame, byte unsigned got[$],
                              byte unsigned want[$]);
    if (got.size() != want.size()) begin
      tb_error($sformatf(
               "%s: %s length %0d, model %0d", frame.describe(), what, got.size(), want.size()));
    end
    for (int i = 0; i < got.size() && i < want.size(); i++) begin
      if (got[i] != want[i]) begin
        tb_error(
            $sformatf(
            "%s: %s byte %0d is 0x%02h, model 0x%02h", frame.describe(), what, i, got[i], want[i]));
        break;
      end
    end
  endfunction

  // --------------------------------------------------------------------------
  // Output captures for the dissector check
  // --------------------------------------------------------------------------
  function void open_captures(string base);
    if (tb_pcap_write_open(
            PCAP_FRAMES, {base, "_out.pcap"}
        ) != 0 || tb_pcap_write_open(
            PCAP_REPORTS, {base, "_rpt.pcap"}
        ) != 0) begin
      tb_error($sformatf("cannot write captures %s_*.pcap", base));
      return;
    end
    skip_file = $fopen({base, "_out.skip"}, "w");
    bad_file  = $fopen({base, "_out.bad"}, "w");
    if (skip_file == 0 || bad_file == 0) begin
      tb_error($sformatf("cannot write %s_out.skip or %s_out.bad", base, base));
      return;
    end
    capture_open = 1'b1;
  endfunction

  function void capture(int handle, byte unsigned bytes[$], longint c, bit skip);
    if (!capture_open) begin
      return;
    end
    foreach (bytes[i]) begin
      tb_pcap_write_byte(handle, int'(bytes[i]));
    end
    if (tb_pcap_write_end(handle, c * 2778 / 1000) != 0) begin
      tb_error("capture write failed");
    end
    if (handle == PCAP_FRAMES) begin
      pcap_frames++;
      if (skip) begin
        $fdisplay(skip_file, "%0d", pcap_frames);
      end
    end else begin
      pcap_reports++;
    end
  endfunction

  function void close_captures();
    if (!capture_open) begin
      return;
    end
    if (tb_pcap_write_close(PCAP_FRAMES) != 0 || tb_pcap_write_close(PCAP_REPORTS) != 0) begin
      tb_error("capture close failed");
    end
    $fclose(skip_file);
    $fclose(bad_file);
    capture_open = 1'b0;
  endfunction

endclass
