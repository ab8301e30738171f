// ============================================================================
// tb_test_ageing.svh : scrub walk and maintenance under traffic
// ============================================================================
// Included in the body of class tb_test.

  // ==========================================================================
  // Scrub walk to the flow records
  // ==========================================================================
  // The walk visits every exact-match way, ternary result, action program and
  // stateful register of each stage before the first flow-record word.
  localparam int WALK_STAGE_SLOTS = 2 * mi_pkg::EM_ROWS * 5 + mi_pkg::TCM_ENTRIES +
      mi_pkg::ACT_PROGS + mi_pkg::SAL_WORDS;
  localparam int WALK_SLOTS_TO_FLOW = mi_pkg::NUM_STAGES * WALK_STAGE_SLOTS;
  localparam int WALK_SPACING = 16;
  localparam int WALK_LEAD = 600;
  localparam int WALK_SLACK = 8192;
  localparam int WALK_POLL = 16;
  localparam int WALK_TAIL = 64;
  localparam int FLOW_WORDS = 2;

  longint walk_enabled;

  // The walk runs at the shortest interval. A single-bit error on the last
  // stateful register of the last stage marks the slot just ahead of the
  // flow records, so its log shows when the walk gets there.
  task walk_start();
    ecc_inject(walk_marker_ram(), mi_pkg::SAL_WORDS - 1, 1);
    reg_write(REG_SCRUB_INTERVAL, 32'(WALK_SPACING));
    reg_write(REG_CTRL, 32'h7);
    walk_enabled = cycle;
  endtask

  function int walk_marker_ram();
    return ecc_ram_sal(mi_pkg::NUM_STAGES - 1);
  endfunction

  function longint walk_due();
    return walk_enabled + longint'(WALK_SLOTS_TO_FLOW) * longint'(WALK_SPACING);
  endfunction

  // The model learns of a scrub only after it, so the log is read unchecked
  task walk_log_read(int ram, int offset, output bit [31:0] value);
    reg_read(REG_ECC_LOG + 16'(16 * ram + offset), value, 1'b0);
  endtask

  task walk_marker_seen(output bit seen);
    bit [31:0] value;
    walk_log_read(walk_marker_ram(), 0, value);
    seen = value != 0;
  endtask

  // Waits for the walk's arrival at the flow records while idle
  task walk_to_flow_records(output longint reached);
    bit seen;
    ecc_idle_until(walk_due() - longint'(WALK_LEAD));
    walk_marker_seen(seen);
    if (seen) begin
      tb_error("the walk reached the flow records early");
    end
    while (!seen && cycle < walk_due() + longint'(WALK_SLACK) && !stop_request) begin
      wait_cycles(WALK_POLL);
      walk_marker_seen(seen);
    end
    reached = cycle - walk_enabled;
    $display("MEASURE walk_to_flow_records cycles=%0d slots=%0d interval=%0d", reached,
             WALK_SLOTS_TO_FLOW, WALK_SPACING);
    if (!seen) begin
      tb_error($sformatf("the walk had not reached the flow records %0d cycles after enable",
                         reached));
    end
  endtask

  task walk_marker_logged();
    mi_dpi_ecc_scrub(walk_marker_ram(), mi_pkg::SAL_WORDS - 1, mi_pkg::SAL_WORDS - 1);
  endtask

  // ==========================================================================
  // Ageing by the walk
  // ==========================================================================
  // Flows go idle, time moves into the second half of the report-time wrap,
  // and the walk passes their records and marks the old ones refresh-due.
  // After the wrap the idle flows look young, so only the mark gives them a
  // refresh.
  task test_fw_ageing();
    int     aged_first;
    int     aged_words;
    longint window_at;
    longint reached;
    standard_setup("fw_ageing");
    load_watch_program();
    configure_watch(32'hFFFF_FFFF, 255);
    env.time_step = 0;
    aged_first = int'(tb_meta(-1, "aged_first", 0));
    aged_words = int'(tb_meta(-1, "aged_words", 0));
    window_at  = tb_meta(-1, "window_at", 0);

    // New flows, then the walk with time in the ageing window. The walk is
    // enabled only now, because the reduced walk is short enough to reach
    // the records before the flows are in.
    run_script(0, aged_first, 1'b0);
    set_time_now(longint'(window_at));
    walk_start();
    walk_to_flow_records(reached);
    idle_cycles((aged_words + 1) * WALK_SPACING + WALK_TAIL);
    mi_dpi_fw_age(window_at);
    walk_marker_logged();
    read_watch_state();
    ecc_check_logs("after the walk");
    ecc_require_events();

    // Across the wrap
    run_script(aged_first, frame_count - aged_first, 1'b0);
    read_watch_state();
    finish();
  endtask

  // ==========================================================================
  // Flow-record scrub under back-to-back frames
  // ==========================================================================
  // One-beat frames run back to back on the records of flow-record words 0
  // and 1 while the walk scrubs words 0 to 4, and the frames keep rewriting
  // those records. A single-bit error waits in word 3 and a double-bit error
  // in word 4, where no frame goes.
  localparam int SCRUB_SINGLE_RECORD = 13;
  localparam int SCRUB_DOUBLE_RECORD = 18;
  localparam int SCRUB_RECORDS = 8;

  task test_fw_scrub_frames();
    bit        seen;
    bit [31:0] value;
    longint    started;
    longint    marker_at;
    longint    passed_at;
    int        rounds;
    standard_setup("fw_scrub");
    load_watch_program();
    configure_watch(32'hFFFF_FFFF, 255);
    env.time_step = 3;
    ecc_inject(ECC_RAM_FLOW, SCRUB_SINGLE_RECORD, 1);
    ecc_inject(ECC_RAM_FLOW, SCRUB_DOUBLE_RECORD, 2);
    walk_start();
    ecc_idle_until(walk_due() - longint'(WALK_LEAD));
    walk_marker_seen(seen);
    if (seen) begin
      tb_error("the walk reached the flow records before the frames");
    end

    // Frames until the walk has passed the double-bit error
    env.tm.gap_in_pct  = 0;
    env.tm.gap_out_pct = 0;
    env.mac.ready_pct  = 100;
    started            = cycle;
    marker_at          = -1;
    passed_at          = -1;
    rounds             = 0;
    while (passed_at < 0 && cycle < walk_due() + longint'(WALK_SLACK) && !stop_request) begin
      if (env.tm.queue.size() < 16) begin
        send_frames(0, frame_count);
        rounds++;
      end
      if (marker_at < 0) begin
        walk_marker_seen(seen);
        if (seen) marker_at = cycle;
      end else begin
        walk_log_read(ECC_RAM_FLOW, 4, value);
        if (value != 0) passed_at = cycle;
      end
    end
    while (cycle < passed_at + longint'(WALK_TAIL) && !stop_request) begin
      if (env.tm.queue.size() < 16) begin
        send_frames(0, frame_count);
        rounds++;
      end
      @(tick);
    end
    wait_quiet();
    $display("MEASURE fw_scrub_frames started=%0d marker=%0d passed=%0d ended=%0d rounds=%0d",
             started - walk_enabled, marker_at - walk_enabled, passed_at - walk_enabled,
             cycle - walk_enabled, rounds);
    if (marker_at < 0 || passed_at < 0) begin
      tb_error("the walk did not pass the flow records under the frames");
    end

    // Scrubs in walk order, then records and logs against the model
    walk_marker_logged();
    mi_dpi_ecc_scrub(ECC_RAM_FLOW, SCRUB_SINGLE_RECORD, SCRUB_SINGLE_RECORD / ECC_FLOW_PER_WORD);
    mi_dpi_ecc_scrub(ECC_RAM_FLOW, SCRUB_DOUBLE_RECORD, SCRUB_DOUBLE_RECORD / ECC_FLOW_PER_WORD);
    for (int index = 0; index < SCRUB_RECORDS; index++) begin
      read_table(TABLE_FLOW, 0, index, FLOW_WORDS);
    end
    read_table(TABLE_FLOW, 0, SCRUB_SINGLE_RECORD, FLOW_WORDS);
    read_table(TABLE_FLOW, 0, SCRUB_DOUBLE_RECORD, FLOW_WORDS);
    ecc_check_logs("after the walk under frames");
    ecc_require_events();
    finish();
  endtask

  // ==========================================================================
  // Throughput with maintenance traffic
  // ==========================================================================
  // The sweep of top_sweep, repeated with the scrub at its reset interval
  // and a stateful register write every MAINT_WRITE_EVERY frames. The stages
  // are off, so the writes change no frame.
  localparam int MAINT_ROUNDS = 30;
  localparam int MAINT_WRITE_EVERY = 1000;

  task test_sweep_maint();
    int          first;
    int          writes;
    int          total;
    int unsigned words[17];
    bit   [31:0] interval;
    standard_setup("sweep");
    reg_read(REG_SCRUB_INTERVAL, interval);
    reg_write(REG_CTRL, 32'h4);
    env.begin_phase("sweep_maint");
    first = env.tm.next_index;
    total = MAINT_ROUNDS * frame_count;
    for (int round = 0; round < MAINT_ROUNDS; round++) begin
      send_frames(0, frame_count);
    end

    // Table writes as the frames go in
    writes = 0;
    while ((!env.tm.idle() || env.tm.open != null) && !stop_request) begin
      if (env.tm.next_index - first >= (writes + 1) * MAINT_WRITE_EVERY) begin
        foreach (words[k]) words[k] = 0;
        words[0] = 32'h5CA0_0000 | 32'(writes);
        words[1] = ~words[0];
        tb_prog_clear();
        tb_prog_table_write(TABLE_SAL, writes % mi_pkg::NUM_STAGES, writes, words, 2);
        send_program();
        writes++;
      end else begin
        @(tick);
      end
    end
    wait_quiet();
    env.report_phase();
    $display("MEASURE sweep_maint frames=%0d table_writes=%0d scrub_interval=%0d throughput_gbps=%0.2f",
             env.frames_checked, writes, interval, env.throughput_gbps());
    if (env.throughput_gbps() < 200.0) begin
      tb_error($sformatf("sweep with maintenance %0.2f Gb/s below 200", env.throughput_gbps()));
    end
    if (env.frames_checked != total || env.frames_lost != 0) begin
      tb_error($sformatf("sweep with maintenance checked %0d of %0d frames", env.frames_checked,
                         total));
    end
    if (writes != total / MAINT_WRITE_EVERY) begin
      tb_error($sformatf("%0d table writes under the sweep, %0d expected", writes,
                         total / MAINT_WRITE_EVERY));
    end
    for (int n = 0; n < writes; n++) begin
      read_table(TABLE_SAL, n % mi_pkg::NUM_STAGES, n, 2);
    end
    finish();
  endtask
