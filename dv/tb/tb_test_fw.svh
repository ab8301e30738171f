// ============================================================================
// tb_test_fw.svh : flow watch and report tests
// ============================================================================
// Included in the body of class tb_test.

  tb_frame script_frames[$];

  // --------------------------------------------------------------------------
  // Program: the last stage alone picks the collector from the ingress port
  // --------------------------------------------------------------------------
  // Ingress port bits 1:0 name the collector, and bit 2 leaves the flow watch
  // off for the frame.
  task load_watch_program();
    int unsigned ops      [16];
    int unsigned data     [ 4];
    int unsigned em_sel   [ 4];
    int unsigned em_mask  [ 4];
    int unsigned tcm_sel  [ 4];
    int unsigned tcm_mask [ 4];
    int unsigned value    [ 4];
    int          last = mi_pkg::NUM_STAGES - 1;
    tb_prog_clear();
    for (int stage = 0; stage < mi_pkg::NUM_STAGES; stage++) begin
      tb_prog_stage_enable(stage, int'(stage == last));
    end
    em_sel   = '{127, 127, 127, 127};
    em_mask  = '{0, 0, 0, 0};
    tcm_sel  = '{64, 127, 127, 127};
    tcm_mask = '{0, 0, 0, 32'h0007_0000};
    tb_prog_stage_keys(last, em_sel, em_mask, tcm_sel, tcm_mask);

    foreach (ops[k]) ops[k] = 0;
    ops[0] = tb_prog_op(9, 0, tb_prog_opnd(1, 0), tb_prog_opnd(1, 1), 0);
    tb_prog_program(last, 4, ops, 0, 0);
    ops[0] = 0;
    tb_prog_program(last, 5, ops, 0, 0);

    // Flow watch off
    value    = '{0, 0, 0, 32'h0004_0000};
    tcm_mask = '{0, 0, 0, 32'h0004_0000};
    data     = '{0, 0, 0, 0};
    tb_prog_tcam(last, 0, value, tcm_mask, 1, 5, data);

    // Flow watch on, to the collector of the port
    tcm_mask = '{0, 0, 0, 32'h0007_0000};
    for (int collector = 0; collector < 4; collector++) begin
      value = '{0, 0, 0, 32'(collector) << 16};
      data  = '{32'hF00, 32'h800 | (32'(collector) << 8), 0, 0};
      tb_prog_tcam(last, 1 + collector, value, tcm_mask, 1, 4, data);
    end
    data = '{32'hF00, 32'h900, 0, 0};
    tb_prog_stage_default(last, 4, data);
    send_program();
  endtask

  // Templates, token buckets, hash, flow watch registers and queue entries
  task configure_watch(int unsigned rate, int unsigned burst);
    for (int collector = 0; collector < 4; collector++) begin
      bit [15:0] base_addr = REG_RPT_BASE + 16'(collector) * REG_RPT_STRIDE;
      for (int word = 0; word < 11; word++) begin
        reg_write(base_addr + 16'(4 * word), 32'(tb_meta(
                  -1, $sformatf("template%0d_%0d", collector, word), 0)));
      end
      reg_write(base_addr + REG_RPT_RATE, rate);
      reg_write(base_addr + REG_RPT_BURST, burst);
    end

    // FW_HASH_SEL1 names a container without its valid bit, so it is skipped
    reg_write(REG_FW_HASH_SEL, 32'h8000_000A);
    reg_write(REG_FW_HASH_SEL + 16'd4, 32'h0000_0010);
    reg_write(REG_FW_HASH_SEL + 16'd12, 32'h8000_0009);
    apply_watch_registers(-1);

    tb_prog_clear();
    for (int queue = 0; queue < 64; queue++) begin
      int unsigned words[17];
      longint      control = tb_meta(-1, $sformatf("hyst%0d_ctl", queue), -1);
      if (control < 0) continue;
      foreach (words[k]) words[k] = 0;
      words[0] = 32'(tb_meta(-1, $sformatf("hyst%0d_high", queue), 0));
      words[1] = 32'(tb_meta(-1, $sformatf("hyst%0d_low", queue), 0));
      words[2] = 32'(control);
      tb_prog_table_write(6, 0, queue, words, 3);
    end
    send_program();
    if (tb_meta(-1, "ctrl", -1) < 0) begin
      reg_write(REG_CTRL, 32'h3);
    end
  endtask

  // Flow watch registers a frame (or the global line, index -1) asks for
  task apply_watch_registers(int index);
    apply_register(index, "fw_lat_shift", REG_FW_LAT_SHIFT);
    apply_register(index, "fw_depth_shift", REG_FW_LAT_SHIFT + 16'd4);
    apply_register(index, "fw_lat_delta", REG_FW_LAT_SHIFT + 16'd8);
    apply_register(index, "fw_depth_delta", REG_FW_LAT_SHIFT + 16'd12);
    apply_register(index, "fw_refresh", REG_FW_REFRESH);
    apply_register(index, "fw_time_shift", REG_FW_TIME_SHIFT);
    apply_register(index, "ctrl", REG_CTRL);
    apply_register(index, "report_bitmap", REG_REPORT_BITMAP);
  endtask

  task apply_register(int index, string key, bit [15:0] addr);
    longint value = tb_meta(index, key, -1);
    if (value >= 0) begin
      reg_write(addr, 32'(value));
    end
  endtask

  function bit has_watch_registers(int index);
    return tb_meta(index, "fw_lat_shift", -1) >= 0 || tb_meta(index, "fw_depth_shift", -1) >= 0 ||
        tb_meta(index, "fw_lat_delta", -1) >= 0 || tb_meta(index, "fw_depth_delta", -1) >= 0 ||
        tb_meta(index, "fw_refresh", -1) >= 0 || tb_meta(index, "fw_time_shift", -1) >= 0 ||
        tb_meta(index, "ctrl", -1) >= 0 || tb_meta(index, "report_bitmap", -1) >= 0;
  endfunction

  // --------------------------------------------------------------------------
  // Scripted frames on frozen time
  // --------------------------------------------------------------------------
  // A frame with "at" runs at that egress time. Time stands still between
  // two such frames, so every hop latency equals the frame's ts_offset. A
  // script that sets out to raise only some reasons clears every_reason.
  task run_script(int first, int count, bit every_reason = 1'b1);
    for (int i = first; i < first + count && i < frame_count && !stop_request; i++) begin
      longint  at = tb_meta(i, "at", -1);
      tb_frame frame;
      if ((at >= 0 && longint'(env.time_next) != at) || has_watch_registers(i) ||
          tb_meta(i, "quiet", 0) != 0 || tb_meta(i, "record_index", -1) >= 0) begin
        wait_quiet(16);
        apply_watch_registers(i);
        write_record(i);
        if (at >= 0 && longint'(env.time_next) != at) begin
          set_time_now(longint'(at));
        end
      end
      frame = make_frame(i);
      env.tm.push(frame);
      script_frames.push_back(frame);
    end
    wait_quiet();
    check_script_reasons(every_reason);
  endtask

  // Flow record written through the table registers
  task write_record(int index);
    int unsigned words[17];
    longint      record = tb_meta(index, "record_index", -1);
    if (record < 0) return;
    foreach (words[k]) words[k] = 0;
    words[0] = 32'(tb_meta(index, "record_lo", 0));
    words[1] = 32'(tb_meta(index, "record_hi", 0));
    tb_prog_clear();
    tb_prog_table_write(5, 0, int'(record), words, 2);
    send_program();
  endtask

  task set_time_now(longint unsigned value);
    if (value < env.time_next) begin
      tb_error($sformatf("time would move back from %0d to %0d", env.time_next, value));
    end
    env.set_time(value);
    wait_cycles(2);
  endtask

  // Reasons of the model against those the frame generator worked out
  function void check_script_reasons(bit every_reason);
    int unsigned raised[7];
    foreach (script_frames[i]) begin
      tb_frame frame = script_frames[i];
      longint  expect_reasons = tb_meta(frame.source, "expect", -1);
      for (int r = 0; r < 7; r++) begin
        raised[r] += 32'(frame.exp_reasons[r]);
      end
      if (expect_reasons >= 0 && frame.exp_reasons != 32'(expect_reasons)) begin
        tb_error($sformatf(
                 "%s: model raised reasons 0x%02h, generator 0x%02h",
                 frame.describe(),
                 frame.exp_reasons,
                 expect_reasons
                 ));
      end
    end
    $display("MEASURE reasons latency=%0d depth=%0d new=%0d eviction=%0d refresh=%0d up=%0d down=%0d",
             raised[0], raised[1], raised[2], raised[3], raised[4], raised[5], raised[6]);
    foreach (raised[r]) begin
      if (every_reason && raised[r] == 0) begin
        tb_error($sformatf("no frame raised report reason %0d", r));
      end
    end
    script_frames.delete();
  endfunction

  // Flow records and queue entries against the model
  task read_watch_state();
    int records = int'(tb_meta(-1, "read_records", 0));
    for (int number = 0; number < records; number++) begin
      read_table(5, 0, int'(tb_meta(-1, $sformatf("record%0d", number), 0)), 2);
    end
    for (int queue = 0; queue < 8; queue++) begin
      read_table(6, 0, queue, 3);
    end
  endtask

  // --------------------------------------------------------------------------
  // Tests
  // --------------------------------------------------------------------------
  task test_fw_reasons();
    standard_setup("fw_reasons");
    load_watch_program();
    configure_watch(32'hFFFF_FFFF, 255);
    env.time_step = 0;
    run_script(0, frame_count);
    read_watch_state();
    finish();
  endtask

  // --------------------------------------------------------------------------
  // Reports that a limit may drop
  // --------------------------------------------------------------------------
  // From here on a report that leaves must be one the model built, in order,
  // with the next sequence number of its collector. The hardware sequence
  // numbers are read first, and the model already agrees with them.
  task begin_report_subset();
    bit [31:0] value;
    wait_quiet(16);
    for (int collector = 0; collector < 4; collector++) begin
      reg_read(REG_RPT_BASE + 16'(collector) * REG_RPT_STRIDE + REG_RPT_SEQ, value);
      env.rpt_seq_next[collector] = value;
      env.skipped_by_collector[collector] = 0;
    end
    env.report_exact  = 1'b0;
    env.report_subset = 1'b1;
  endtask

  // The reports the model expected and that never left were dropped for
  // the given cause (0 token, 1 FIFO full). The model is told, so that its
  // counters and sequence numbers can be compared with the block's again.
  task end_report_subset(int cause, output int unsigned dropped);
    wait_quiet();
    while (env.expect_rpt.size() > 0) begin
      env.skip_report();
    end
    dropped = 0;
    for (int collector = 0; collector < 4; collector++) begin
      mi_dpi_rpt_dropped(collector, cause, env.skipped_by_collector[collector]);
      dropped += env.skipped_by_collector[collector];
      env.skipped_by_collector[collector] = 0;
    end
    env.report_subset = 1'b0;
    env.report_exact  = 1'b1;
    check_report_registers();
  endtask

  task check_report_registers();
    bit [31:0] value;
    for (bit [15:0] addr = REG_RPT_SENT; addr <= REG_RPT_DROP_OFF; addr += 4) begin
      reg_read(addr, value);
    end
    for (int collector = 0; collector < 4; collector++) begin
      reg_read(REG_RPT_BASE + 16'(collector) * REG_RPT_STRIDE + REG_RPT_SEQ, value);
    end
  endtask

  // --------------------------------------------------------------------------
  // Report port held not ready
  // --------------------------------------------------------------------------
  // The same frames twice: with the report port always ready, then with it
  // held low for long periods. The main path must not notice.
  task test_report_stall();
    int          latency_ready [int];
    real         rate_ready;
    int unsigned dropped;
    standard_setup("report_stall");
    load_watch_program();
    configure_watch(32'hFFFF_FFFF, 255);

    env.begin_phase("report_ready");
    send_frames(0, frame_count);
    wait_quiet();
    env.report_phase();
    check_report_registers();
    latency_ready = env.latency_of_source;
    rate_ready    = env.throughput_gbps();

    begin_report_subset();
    env.begin_phase("report_held");
    send_frames(0, frame_count);
    hold_report_port(2500, 500);
    end_report_subset(1, dropped);
    env.report_phase();

    $display("MEASURE report_stall dropped_full=%0d throughput_ready=%0.2f throughput_held=%0.2f",
             dropped, rate_ready, env.throughput_gbps());
    if (dropped == 0) begin
      tb_error("no report was dropped while the report port was held");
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
    finish();
  endtask

  // Report port low for 'low' cycles and high for 'high', until every frame
  // has been sent
  task hold_report_port(int low, int high);
    while (!stop_request && (!env.tm.idle() || env.tm.open != null)) begin
      env.col.ready_pct = 0;
      wait_cycles(low);
      env.col.ready_pct = 100;
      wait_cycles(high);
    end
    env.col.ready_pct = 100;
  endtask
