// ============================================================================
// tb_test_sink_rpt.svh : sink exports, report rate and sink targets
// ============================================================================
// Included in the body of class tb_test.

  localparam int EXPORT_BEATS_MAX = 11;
  localparam int EXPORT_SPACING = 16;

  tb_frame sink_sent[$];

  // --------------------------------------------------------------------------
  // Setup and checks shared by the sink tests
  // --------------------------------------------------------------------------
  task export_setup(string kind);
    env.open_captures(base);
    void'(generate_frames(kind, "gen_sink_frames"));
    wait_reset_done();
    load_default_program();
    configure_from_meta();
    wait_sweep();
    reg_write(REG_SINK_PORTS, 32'(tb_meta(-1, "sink_ports", 0)));
  endtask

  // Sink counters against the model, then the usual end of test
  task export_finish();
    bit [31:0] value;
    wait_quiet();
    reg_read(REG_SINK_STRIP, value);
    reg_read(REG_SINK_ERR, value);
    finish();
  endtask

  function int report_beats(int length);
    return (length + BUS_BYTES - 1) / BUS_BYTES;
  endfunction

  // Template and bucket of one collector
  task set_bucket(int collector, int unsigned rate, int unsigned burst);
    bit [15:0] base_addr = REG_RPT_BASE + 16'(collector) * REG_RPT_STRIDE;
    reg_write(base_addr + REG_RPT_RATE, rate);
    reg_write(base_addr + REG_RPT_BURST, burst);
  endtask

  // Frames of the file at a fixed spacing, kept in sink_sent for the checks
  // after the model has run them
  task send_spaced(int first, int count, int spacing);
    longint start = cycle + 2;
    for (int i = first; i < first + count && i < frame_count; i++) begin
      tb_frame frame = make_frame(i);
      int      offset = (i - first) * spacing;
      frame.not_before = start + longint'(offset);
      env.tm.push(frame);
      sink_sent.push_back(frame);
    end
  endtask

  // --------------------------------------------------------------------------
  // Exports of one to eleven beats, and flow watch reasons on sink frames
  // --------------------------------------------------------------------------
  // Every export goes to collector 0 with its bucket far from empty, so each
  // one must leave, byte for byte and in sequence. The generator gives each
  // frame the beats its export must take, and the model must agree.
  task test_sink_exports();
    int      scripted;
    int      by_beats [EXPORT_BEATS_MAX+1];
    int      exports;
    int      reports;
    export_setup("sink_exports");
    load_watch_program();
    configure_watch(32'hFFFF_FFFF, 255);
    scripted = int'(tb_meta(-1, "scripted_first", longint'(frame_count)));

    reports = env.reports_checked;
    sink_sent.delete();
    send_spaced(0, scripted, EXPORT_SPACING);
    wait_quiet();
    foreach (sink_sent[i]) begin
      tb_frame frame = sink_sent[i];
      int      beats = int'(tb_meta(frame.source, "export_beats", 0));
      bit      error = tb_meta(frame.source, "sink_error", 0) != 0;
      if (beats == 0 && !error) begin
        if (frame.exp_report) tb_error({frame.describe(), ": transit frame reported"});
        continue;
      end
      if (error) begin
        if (frame.exp_report || frame.exp_reasons[SINK_REASON]) begin
          tb_error({frame.describe(), ": sink error frame exported"});
        end
        continue;
      end
      if (!frame.exp_report || !frame.exp_reasons[SINK_REASON]) begin
        tb_error($sformatf("%s: no export, reasons 0x%0h", frame.describe(), frame.exp_reasons));
        continue;
      end
      if (report_beats(frame.exp_rpt.size()) != beats) begin
        tb_error($sformatf("%s: export of %0d bytes, the generator gives %0d beats",
                           frame.describe(), frame.exp_rpt.size(), beats));
        continue;
      end
      by_beats[beats]++;
      exports++;
    end
    $display("MEASURE sink_exports exports=%0d reports=%0d beats=%p", exports,
             env.reports_checked - reports, by_beats);
    for (int beats = 1; beats <= EXPORT_BEATS_MAX; beats++) begin
      if (by_beats[beats] == 0) tb_error($sformatf("no export of %0d beats", beats));
    end
    if (env.reports_checked - reports != exports) begin
      tb_error($sformatf("%0d reports left for %0d exports", env.reports_checked - reports,
                         exports));
    end

    // Flow watch reasons met by the sink reason, one report each
    reports = env.reports_checked;
    env.time_step = 0;
    run_script(scripted, frame_count - scripted);
    if (env.reports_checked - reports != frame_count - scripted) begin
      tb_error($sformatf("%0d reports left for %0d scripted sink frames",
                         env.reports_checked - reports, frame_count - scripted));
    end
    export_finish();
  endtask

  // --------------------------------------------------------------------------
  // Report beats above the limit
  // --------------------------------------------------------------------------
  // Every frame is a sink frame exporting to collector 1, whose bucket is
  // full at the start. The beats that leave are the burst plus the tokens
  // earned between the first and the last frame's egress time.
  task test_sink_report_rate();
    localparam int unsigned RATE = 32'd214748365;
    localparam int unsigned BURST = 16;
    int          repeats;
    tb_frame     first;
    tb_frame     last;
    real         elapsed;
    real         expected;
    real         deviation;
    int unsigned dropped;
    int unsigned reports;
    longint      beats;
    longint      offered;
    export_setup("sink_report_rate");
    load_stage_tables();
    configure_reports();
    for (int collector = 0; collector < 4; collector++) begin
      set_bucket(collector, RATE, BURST);
    end
    idle_cycles(200);
    begin_report_subset();
    reports = env.reports_checked;
    beats   = env.col.beats;
    repeats = int'(tb_meta(-1, "repeat", 1000));
    for (int i = 0; i < repeats && !stop_request; i++) begin
      last = make_frame(i % frame_count);
      if (i == 0) first = last;
      offered += tb_meta(i % frame_count, "export_beats", 0);
      env.tm.push(last);
      while (env.tm.queue.size() > 64 && !stop_request) @(tick);
    end
    end_report_subset(0, dropped);
    reports = env.reports_checked - reports;
    beats   = env.col.beats - beats;

    if (first == null || !first.sampled || !last.sampled) begin
      tb_error("the first or the last frame was never sampled, so no rate is measured");
      export_finish();
      return;
    end
    elapsed   = real'(last.egress_time - first.egress_time);
    expected  = real'(BURST) + elapsed * real'(RATE) / 4294967296.0;
    deviation = 100.0 * (real'(beats) - expected) / expected;
    $display(
        "MEASURE sink_report_rate frames=%0d offered_beats=%0d reports=%0d dropped=%0d beats=%0d expected_beats=%0.1f deviation_pct=%0.3f",
        repeats, offered, reports, dropped, beats, expected, deviation);
    if (offered < 2 * beats) begin
      tb_error($sformatf("%0d beats offered, not well above the %0d the rate allows", offered,
                         beats));
    end
    if (deviation > 1.0 || deviation < -1.0) begin
      tb_error($sformatf("%0d report beats, %0.1f expected at the set rate", beats, expected));
    end
    export_finish();
  endtask

  // --------------------------------------------------------------------------
  // Report port held not ready under sink frames
  // --------------------------------------------------------------------------
  // The same frames twice, with the report port ready and then held low for
  // long periods. Output bytes are checked against the model both times, and
  // each frame's latency and the output rate must not change.
  task test_sink_report_stall();
    int          latency_ready[int];
    real         rate_ready;
    int unsigned dropped;
    export_setup("sink_report_stall");
    load_watch_program();
    configure_watch(32'hFFFF_FFFF, 255);

    env.begin_phase("sink_report_ready");
    send_frames(0, frame_count);
    wait_quiet();
    env.report_phase();
    check_report_registers();
    latency_ready = env.latency_of_source;
    rate_ready    = env.throughput_gbps();

    begin_report_subset();
    env.begin_phase("sink_report_held");
    send_frames(0, frame_count);
    hold_report_port(2500, 500);
    end_report_subset(1, dropped);
    env.report_phase();

    $display("MEASURE sink_report_stall dropped_full=%0d throughput_ready=%0.2f throughput_held=%0.2f",
             dropped, rate_ready, env.throughput_gbps());
    if (dropped == 0) begin
      tb_error("no export was dropped while the report port was held");
    end
    if (env.throughput_gbps() != rate_ready || env.out_frames != frame_count) begin
      tb_error($sformatf("main path %0.3f Gb/s with the report port held, %0.3f when ready",
                         env.throughput_gbps(), rate_ready));
    end
    foreach (latency_ready[source]) begin
      if (!env.latency_of_source.exists(source)) begin
        tb_error($sformatf("frame %0d not measured with the report port held", source));
      end else if (env.latency_of_source[source] != latency_ready[source]) begin
        tb_error($sformatf("frame %0d latency %0d cycles with the report port held, %0d when ready",
                           source, env.latency_of_source[source], latency_ready[source]));
      end
    end
    export_finish();
  endtask

  // --------------------------------------------------------------------------
  // Sweep of sink frames
  // --------------------------------------------------------------------------
  // The rate is counted on the received bytes. Collector 0 earns 0.9 beats a
  // cycle and holds 16, so its exports are limited by tokens alone and the
  // report FIFO never fills.
  task test_sink_sweep();
    localparam int unsigned RATE = 32'd1288490189;
    localparam int unsigned BURST = 16;
    real         bits;
    real         rate;
    longint      cycles;
    int unsigned dropped;
    int          missing;
    export_setup("sink_sweep");
    configure_watch(RATE, BURST);
    for (int collector = 1; collector < 4; collector++) begin
      set_bucket(collector, 0, BURST);
    end
    begin_report_subset();
    env.begin_phase("sink_sweep");
    sink_sent.delete();
    send_spaced(0, frame_count, 0);
    wait_quiet();
    end_report_subset(0, dropped);
    env.report_phase();

    if (env.frames_checked != frame_count || env.out_frames != frame_count ||
        env.frames_lost != 0) begin
      tb_error($sformatf("sink sweep checked %0d of %0d frames", env.frames_checked, frame_count));
      export_finish();
      return;
    end
    foreach (sink_sent[i]) begin
      bits += real'((sink_sent[i].bytes.size() + 20) * 8);
      if (!sink_sent[i].exp_reasons[SINK_REASON]) missing++;
    end
    cycles = env.out_last_cycle - env.out_first_cycle + 1;
    rate   = (cycles > 0) ? bits * CLOCK_MHZ / real'(cycles) / 1000.0 : 0.0;
    $display("MEASURE sink_sweep frames=%0d received_gbps=%0.2f output_gbps=%0.2f exports_dropped=%0d",
             env.out_frames, rate, env.throughput_gbps(), dropped);
    if (missing != 0) begin
      tb_error($sformatf("%0d sweep frames not stripped and exported by the model", missing));
    end
    if (rate < 200.0) begin
      tb_error($sformatf("sink sweep %0.2f Gb/s on received bytes, below 200", rate));
    end
    export_finish();
  endtask

  // --------------------------------------------------------------------------
  // Latency of isolated sink frames
  // --------------------------------------------------------------------------
  // The same frames on the same port, first with SINK_PORTS clear (transit)
  // and then set.
  task test_sink_latency();
    int transit[int];
    int spread;
    export_setup("sink_latency");
    configure_watch(32'hFFFF_FFFF, 255);
    reg_write(REG_SINK_PORTS, 32'h0);
    measure_isolated("transit", 0, frame_count);
    transit = env.latency_of_source;

    reg_write(REG_SINK_PORTS, 32'(tb_meta(-1, "sink_ports", 0)));
    measure_isolated("sink", 0, frame_count);
    foreach (transit[source]) begin
      int difference;
      if (!env.latency_of_source.exists(source)) begin
        tb_error($sformatf("frame %0d not measured as a sink frame", source));
        continue;
      end
      difference = env.latency_of_source[source] - transit[source];
      if (difference < 0) difference = -difference;
      if (difference > spread) spread = difference;
    end
    $display("MEASURE phase=sink_transit latency_spread=%0d", spread);
    if (spread > 2) begin
      tb_error($sformatf("sink and transit latency differ by %0d cycles", spread));
    end
    export_finish();
  endtask
