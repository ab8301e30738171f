// ============================================================================
// tb_test.svh : top-level test sequences
// ============================================================================

class tb_test;

  tb_env env;
  string name;
  int    seed;
  string out_dir;
  string scripts;
  string base;
  int    frame_count;
  int    shim_port;
  int    dscp_value;
  int    dscp_mask;
  bit    check_stage_counters;
  int    poll_limit;

  function new(tb_env test_env, string test_name, int test_seed);
    longint value;
    env  = test_env;
    name = test_name;
    seed = test_seed;
    if (!$value$plusargs("OUT_DIR=%s", out_dir)) out_dir = "build/tb";
    if (!$value$plusargs("SCRIPTS=%s", scripts)) scripts = "dv/scripts";
    if ($value$plusargs("TIME0=%d", value)) env.time_next = value;
    else env.time_next = 64'd1_000_000;
    if ($value$plusargs("TIME_STEP=%d", value)) env.time_step = value;
    if ($value$plusargs("WATCHDOG=%d", value)) env.watchdog_cycles = value;
    if ($value$plusargs("BUDGET=%d", value)) env.budget_cycles = value;
    if ($value$plusargs("ERROR_LIMIT=%d", value)) error_limit = int'(value);
    base = $sformatf("%s/%s_%0d", out_dir, name, seed);
    if ($system({"mkdir -p ", out_dir}) != 0) begin
      tb_error($sformatf("cannot create %s", out_dir));
    end
    poll_limit = 4000;
  endfunction

  task run();
    case (name)
      "smoke":            test_frames("smoke", 0);
      "sweep":            test_sweep();
      "jumbo":            test_frames("jumbo", 1);
      "latency":          test_latency();
      "latency_programs": test_latency_programs();
      "backpressure":     test_backpressure();
      "rx_errors":        test_frames("rx_errors", 1);
      "bitmap":           test_frames("bitmap", 1);
      "hops":             test_frames("hops", 1);
      "time_wrap":        test_time_wrap();
      "mtu":              test_frames("mtu", 1);
      "parser":           test_frames("parser", 1);
      "udp_zero":         test_frames("udp_zero", 0);
      "insert_128_129":   test_insert_128_129();
      "reset_mid":        test_reset_mid();
      "axil":             test_axil();
      "util_qavg":        test_util_qavg("util_qavg");
      "util_zero":        test_util_qavg("util_zero");
      "stages":           test_stages();
      "reports":          test_reports();
      "reset_mid_report": test_reset_mid_report();
      "reset_first":      test_reset_first();
      "report_rate":      test_report_rate();
      "report_rate_burst1": test_report_rate();
      "report_rate_burst2": test_report_rate();
      "race_cuckoo":      test_race_cuckoo();
      "race_tables":      test_race_tables();
      "race_flow":        test_race_flow();
      "race_hyst":        test_race_hyst();
      "race_bank":        test_race_bank();
      "csum_form":        test_csum_form();
      "fw_reasons":       test_fw_reasons();
      "report_stall":     test_report_stall();
      "fw_ageing":        test_fw_ageing();
      "fw_scrub_frames":  test_fw_scrub_frames();
      "sweep_maint":      test_sweep_maint();
      "late_giant":       test_late_giant();
      "throughput_random": test_throughput_random();
      "parse_paths":      test_frames("parse_paths", 1);
      "stage_ops":        test_stage_ops();
      "ecc_frames":       test_ecc_frames();
      "ecc_scrub":        test_ecc_scrub();
      "refuse":           test_refuse();
      "ecc_race":         test_ecc_race();
      "ecc_race_tables":  test_ecc_race_tables();
      "fw_word_errors":   test_fw_word_errors();
      "ecc_em_row":       test_ecc_em_row();
      "fw_word_race":     test_fw_word_race();
      "ecc_em_scrub":     test_ecc_em_scrub();
      "fill":             test_fill();
      "stage_map":        test_stage_map();
      "smoke_reduced":    test_smoke_reduced();
      "fw_spacing":       test_fw_spacing();
      "tbl_index":        test_tbl_index();
      "sal_range":        test_sal_range();
      "shim_reuse":       test_shim_reuse();
      "shim_length":      test_shim_length();
      "shim_unknown":     test_shim_unknown();
      "tbl_errors":       test_tbl_errors();
      "reg_rules":        test_reg_rules();
      "reg_meet":         test_reg_meet();
      "sweep_command":    test_sweep_command();
      "oversize":         test_oversize();
      "out_fields":       test_out_fields();
      "sink_exports":     test_sink_exports();
      "sink_report_rate": test_sink_report_rate();
      "sink_report_stall": test_sink_report_stall();
      "sink_sweep":       test_sink_sweep();
      "sink_latency":     test_sink_latency();
      "sink_round_trip":  test_sink_round_trip();
      "sink_blocks":      test_sink_blocks();
      "sink_errors":      test_sink_errors();
      "sink_late":        test_sink_late();
      "sink_mixed":       test_sink_mixed();
      "sink_reset":       test_sink_reset();
      default:            tb_error($sformatf("unknown test %s", name));
    endcase
  endtask

  // ==========================================================================
  // Waiting
  // ==========================================================================

  task wait_cycles(int cycles);
    repeat (cycles) @(tick);
  endtask

  task wait_until_cycle(longint target);
    while (cycle < target && !stop_request) @(tick);
  endtask

  task wait_reset_done();
    while ((env.in_reset || env.reset_left > 0 || !env.rst_n_next) && !stop_request) begin
      @(tick);
    end
  endtask

  task wait_quiet(int settle = 64);
    int     calm = 0;
    longint start = cycle;
    while (calm < settle && !stop_request) begin
      @(tick);
      calm = (env.quiet() && env.axil.idle()) ? calm + 1 : 0;
      if (cycle - start > env.watchdog_cycles && env.last_progress + longint'(settle) < cycle) begin
        report_missing();
        tb_error("traffic did not drain");
        return;
      end
    end
  endtask

  function void report_missing();
    if (env.tm.queue.size() > 0 || env.tm.sending != null) begin
      tb_error($sformatf("%0d frames still waiting to be sent", env.tm.queue.size()));
    end
    foreach (env.to_sample[i]) tb_error({env.to_sample[i].describe(), " not sampled"});
    foreach (env.to_model[i]) tb_error({env.to_model[i].describe(), " incomplete"});
    foreach (env.expect_out[i]) tb_error({env.expect_out[i].describe(), " never left"});
    if (env.report_exact) begin
      foreach (env.expect_rpt[i]) tb_error({env.expect_rpt[i].describe(), " report missing"});
    end
    foreach (env.mac.done[i]) tb_error("mac: unexpected frame");
    if (env.mac.in_frame && !env.mac.cut) tb_error("mac: frame left open");
    if (env.col.in_frame && !env.col.cut) tb_error("collector: report left open");
  endfunction

  // ==========================================================================
  // Register access
  // ==========================================================================

  task wait_req(tb_axil_req req);
    while (!req.done && !stop_request) begin
      @(tick);
    end
  endtask

  task reg_write(bit [15:0] addr, bit [31:0] data, bit [3:0] strb = 4'hF, bit check = 1'b1);
    tb_axil_req req = env.axil.write(addr, data, strb, check);
    wait_req(req);
  endtask

  task reg_read(bit [15:0] addr, output bit [31:0] data, input bit check = 1'b1,
                input bit [31:0] mask = '1);
    tb_axil_req req = env.axil.read(addr, check, mask);
    wait_req(req);
    data = req.rdata;
  endtask

  task poll_status(bit [15:0] addr, int bit_index, string what);
    bit [31:0] value;
    for (int i = 0; i < poll_limit && !stop_request; i++) begin
      reg_read(addr, value, 1'b0);
      if (!value[bit_index]) begin
        return;
      end
      wait_cycles(8);
    end
    tb_error($sformatf("%s did not clear", what));
  endtask

  task wait_sweep();
    poll_status(REG_STATUS, STATUS_SWEEP_BUSY, "STATUS.sweep_busy");
  endtask

  // Writes from the C drivers, in order, each table command completed first
  task send_program();
    int         count = tb_prog_count();
    tb_axil_req req;
    if (count < 0) begin
      tb_error("program recorder overflow");
      return;
    end
    for (int i = 0; i < count; i++) begin
      bit [15:0] addr = 16'(tb_prog_addr(i));
      req = env.axil.write(addr, tb_prog_data(i));
      if (addr == REG_TBL_CMD) begin
        wait_req(req);
        poll_status(REG_TBL_STATUS, TBL_STATUS_BUSY, "TBL_STATUS.busy");
      end else if (addr == REG_BANK_SWITCH) begin
        wait_req(req);
        poll_status(REG_STATUS, STATUS_SWITCH_PENDING, "STATUS.switch_pending");
      end
    end
    if (req != null) begin
      wait_req(req);
    end
    tb_prog_clear();
  endtask

  task load_default_program();
    bit [31:0] status;
    reg_read(REG_STATUS, status, 1'b0);
    tb_prog_clear();
    tb_prog_default_parse(status[STATUS_ACTIVE_BANK] ? 0 : 1, shim_port, dscp_value, dscp_mask);
    tb_prog_bank_switch();
    send_program();
  endtask

  // Global settings the frame generator asks for
  task configure_from_meta();
    reg_write(REG_NODE_ID, 32'(tb_meta(-1, "node_id", 'h4E4F4445)));
    for (int p = 0; p < LOCAL_PORTS; p++) begin
      longint mtu = tb_meta(-1, $sformatf("mtu%0d", p), -1);
      if (mtu >= 0) begin
        reg_write(REG_MTU + 16'(4 * p), 32'(mtu));
      end
    end
    if (tb_meta(-1, "qavg_k", -1) >= 0) reg_write(REG_QAVG_K, 32'(tb_meta(-1, "qavg_k", 0)));
    if (tb_meta(-1, "util_k", -1) >= 0) reg_write(REG_UTIL_K, 32'(tb_meta(-1, "util_k", 0)));
    if (tb_meta(-1, "util_interval", -1) >= 0) begin
      reg_write(REG_UTIL_INTERVAL, 32'(tb_meta(-1, "util_interval", 0)));
    end
    if (tb_meta(-1, "report_bitmap", -1) >= 0) begin
      reg_write(REG_REPORT_BITMAP, 32'(tb_meta(-1, "report_bitmap", 0)));
    end
    if (tb_meta(-1, "user_cont", -1) >= 0) begin
      reg_write(REG_TMD_USER_CONT, 32'(tb_meta(-1, "user_cont", 0)));
    end
  endtask

  // ==========================================================================
  // Frames
  // ==========================================================================

  function int generate_frames(string kind, string script = "gen_frames");
    string command;
    int    status;
    command = $sformatf("python3 %s/%s.py --test %s --seed %0d --records %0d --out %s.pcap",
                        scripts, script, kind, seed, mi_pkg::FW_RECORDS, base);
    $fflush();
    status = $system(command);
    if (status != 0) begin
      tb_error($sformatf("frame generator failed (%0d): %s", status, command));
      stop_request = 1'b1;
      return 0;
    end
    frame_count = tb_pcap_read({base, ".pcap"});
    if (frame_count <= 0) begin
      tb_error($sformatf("cannot read %s.pcap or its side file", base));
      stop_request = 1'b1;
      return 0;
    end
    shim_port  = int'(tb_meta(-1, "shim_port", 5555));
    dscp_value = int'(tb_meta(-1, "dscp_value", 0));
    dscp_mask  = int'(tb_meta(-1, "dscp_mask", 0));
    return frame_count;
  endfunction

  function tb_frame make_frame(int index);
    tb_frame frame = new();
    int      length = tb_pcap_len(index);
    longint  value;
    frame.source = index;
    frame.label  = name;
    for (int i = 0; i < length; i++) begin
      frame.bytes.push_back(8'(tb_pcap_byte(index, i)));
    end
    frame.random_sideband(env.time_next);

    // Sideband asked for by the generator
    value = tb_meta(index, "ig_port", -1);
    if (value >= 0) frame.ig_port = 16'(value);
    value = tb_meta(index, "eg_port", -1);
    if (value >= 0) frame.eg_port = 16'(value);
    value = tb_meta(index, "qid", -1);
    if (value >= 0) frame.qid = 6'(value);
    value = tb_meta(index, "enq_depth", -1);
    if (value >= 0) frame.enq_depth = 21'(value);
    value = tb_meta(index, "deq_depth", -1);
    if (value >= 0) frame.deq_depth = 21'(value);
    value = tb_meta(index, "ts_offset", -1);
    if (value >= 0) frame.ig_ts = 48'(env.time_next - 64'(value));
    value = tb_meta(index, "ts_ahead", -1);
    if (value >= 0) frame.ig_ts = 48'(env.time_next + 64'(value));
    frame.sb_err   = tb_meta(index, "sb_err", 0) != 0;
    frame.excluded = tb_meta(index, "exclude", 0) != 0;
    if (tb_meta(index, "tshark_bad_tcp", 0) != 0) frame.tshark_bad = "tcp";

    // Beats and their defects
    frame.make_beats();
    shape_beats(frame, index);
    return frame;
  endfunction

  function void shape_beats(tb_frame frame, int index);
    int beats = frame.beat_data.size();
    int bad = int'(tb_meta(index, "bad_keep_beat", -1));
    int cut = int'(tb_meta(index, "abort_after", 0));
    if (bad >= 0 && bad < beats) begin
      // A hole inside the run of kept bytes
      int hole = (bad == beats - 1) ? popcount(frame.beat_keep[bad]) / 2 : 64;
      frame.beat_keep[bad][hole] = 1'b0;
      frame.label = {frame.label, "/bad_keep"};
    end
    if (tb_meta(index, "zero_keep_last", 0) != 0) begin
      frame.beat_data.push_back({32{32'($urandom())}});
      frame.beat_keep.push_back('0);
      frame.label = {frame.label, "/zero_last"};
    end
    if (tb_meta(index, "zero_keep", 0) != 0) begin
      while (frame.beat_data.size() > 1) begin
        void'(frame.beat_data.pop_back());
        void'(frame.beat_keep.pop_back());
      end
      frame.beat_keep[0] = '0;
      frame.label = {frame.label, "/zero_keep"};
    end
    if (cut > 0 && cut < beats) begin
      while (frame.beat_data.size() > cut) begin
        void'(frame.beat_data.pop_back());
        void'(frame.beat_keep.pop_back());
      end
      frame.ends  = 1'b0;
      frame.label = {frame.label, "/aborted"};
    end
    if (tb_meta(index, "stray", 0) != 0) begin
      frame.stray = 1'b1;
      frame.label = {frame.label, "/stray"};
    end
  endfunction

  // Frames of the file into the traffic manager, optionally paced
  function void send_frames(int first, int count, int pace = 0);
    longint start = cycle + 2;
    for (int i = first; i < first + count && i < frame_count; i++) begin
      tb_frame frame = make_frame(i);
      int      offset = (i - first) * pace;
      if (pace > 0) begin
        frame.not_before = start + longint'(offset);
      end
      env.tm.push(frame);
    end
  endfunction

  task standard_setup(string kind);
    env.open_captures(base);
    void'(generate_frames(kind));
    wait_reset_done();
    load_default_program();
    configure_from_meta();
    wait_sweep();
  endtask

  // ==========================================================================
  // End of test
  // ==========================================================================

  task finish();
    wait_quiet();
    report_missing();
    check_counters();
    env.close_captures();
    check_captures();
    $display("SUMMARY test=%s frames_checked=%0d reports_checked=%0d frames_lost=%0d", name,
             env.frames_checked, env.reports_checked, env.frames_lost);
  endtask

  task check_counters();
    bit [31:0] value;
    bit [31:0] enable;
    for (bit [15:0] addr = REG_COUNTERS; addr <= REG_RPT_DROP_OFF; addr += 4) begin
      reg_read(addr, value, env.report_exact || addr < REG_RPT_SENT);
    end
    if (check_stage_counters) begin
      for (
          bit [15:0] addr = REG_STAGE_COUNTERS; addr < REG_STAGE_COUNTERS + 16'h60; addr += 4
      ) begin
        reg_read(addr, value);
      end
    end
    reg_read(REG_IRQ_ENABLE, enable);
    reg_read(REG_IRQ_STATUS, value);
    wait_cycles(2);
    if (irq_level != |(value & enable) || irq_level != (mi_dpi_irq() != 0)) begin
      tb_error($sformatf(
               "o_irq %0d with IRQ_STATUS 0x%0h and IRQ_ENABLE 0x%0h, model %0d",
               irq_level,
               value,
               enable,
               mi_dpi_irq()
               ));
    end
    if (mi_dpi_model_errors() != 0) begin
      tb_error($sformatf("reference model reports %0d internal errors", mi_dpi_model_errors()));
    end
  endtask

  task check_captures();
    string command;
    int    status;
    command = $sformatf(
        "python3 %s/check_pcap.py %s_out.pcap --skip %s_out.skip --expect-bad %s_out.bad --count %0d",
        scripts,
        base,
        base,
        base,
        env.pcap_frames
    );
    $fflush();
    status = $system(command);
    if (status != 0) begin
      tb_error($sformatf("dissector check of the output frames failed (%0d)", status));
    end
    command = $sformatf("python3 %s/check_pcap.py %s_rpt.pcap --count %0d", scripts, base,
                        env.pcap_reports);
    $fflush();
    status = $system(command);
    if (status != 0) begin
      tb_error($sformatf("dissector check of the reports failed (%0d)", status));
    end
  endtask

  `include "tb_test_race.svh"
  `include "tb_test_cover.svh"

  // ==========================================================================
  // Tests
  // ==========================================================================

  // Frames of one file with the traffic shaping the test name implies
  task test_frames(string kind, bit shaped);
    standard_setup(kind);
    if (shaped) begin
      env.tm.gap_in_pct  = 10;
      env.tm.gap_out_pct = 20;
      env.mac.ready_pct  = 80;
    end
    send_frames(0, frame_count);
    finish();
  endtask

  task test_sweep();
    standard_setup("sweep");
    env.begin_phase("sweep");
    send_frames(0, frame_count);
    wait_quiet();
    env.report_phase();
    if (env.throughput_gbps() < 200.0) begin
      tb_error($sformatf("sweep throughput %0.2f Gb/s below 200", env.throughput_gbps()));
    end
    if (env.frames_checked != frame_count || env.frames_lost != 0) begin
      tb_error($sformatf("sweep checked %0d of %0d frames", env.frames_checked, frame_count));
    end
    finish();
  endtask

  task test_backpressure();
    standard_setup("backpressure");
    env.tm.gap_in_pct  = 30;
    env.tm.gap_out_pct = 30;
    env.tm.gap_max     = 6;
    env.mac.ready_pct  = 50;
    env.col.ready_pct  = 50;
    send_frames(0, frame_count / 2);
    wait_quiet();
    env.mac.ready_pct  = 20;
    env.tm.gap_in_pct  = 0;
    env.tm.gap_out_pct = 0;
    send_frames(frame_count / 2, frame_count - frame_count / 2);
    finish();
  endtask

  task test_insert_128_129();
    standard_setup("insert_128_129");
    env.begin_phase("insert_128_129");
    send_frames(0, frame_count);
    wait_quiet();
    env.report_phase();
    finish();
  endtask

  // Latency of isolated, paced and overdriven frames under the default program
  task test_latency();
    int paced;
    standard_setup("latency");
    paced = int'(tb_meta(-1, "paced_first", longint'(frame_count)));
    measure_isolated("isolated", 0, paced);
    measure_streams(paced);
    finish();
  endtask

  task measure_isolated(string phase, int first, int count);
    env.begin_phase(phase);
    for (int i = first; i < first + count; i++) begin
      send_frames(i, 1);
      wait_quiet(8);
    end
    env.report_phase();
    if (env.latency_max > 96) begin
      tb_error($sformatf("%s latency %0d cycles above 96", phase, env.latency_max));
    end
    if (env.latency_max - env.latency_min > 2) begin
      tb_error($sformatf(
               "%s latency spread %0d cycles above 2", phase, env.latency_max - env.latency_min));
    end
  endtask

  task measure_streams(int first);
    int count = frame_count - first;
    int pace = int'(tb_meta(-1, "pace", 2));
    env.begin_phase("paced");
    send_frames(first, count, pace);
    wait_quiet();
    env.report_phase();
    if (env.latency_max > 96) begin
      tb_error($sformatf("paced latency %0d cycles above 96", env.latency_max));
    end
    env.begin_phase("overdriven");
    send_frames(first, count);
    wait_quiet();
    env.report_phase();
  endtask

  // Same frames under three programs: stages off, stages on with no-op
  // actions, and stages with arithmetic and stateful updates
  task test_latency_programs();
    int latency[3][int];
    int spread;
    standard_setup("latency");
    for (int number = 0; number < 3; number++) begin
      load_stage_program(number);
      measure_isolated($sformatf("program%0d", number), 0, frame_count);
      latency[number] = env.latency_of_source;
    end

    // The same frame under each program
    spread = 0;
    foreach (latency[0][source]) begin
      int low = latency[0][source];
      int high = latency[0][source];
      for (int number = 1; number < 3; number++) begin
        if (!latency[number].exists(source)) begin
          tb_error($sformatf("frame %0d not measured under program %0d", source, number));
          continue;
        end
        if (latency[number][source] < low) low = latency[number][source];
        if (latency[number][source] > high) high = latency[number][source];
      end
      if (high - low > spread) spread = high - low;
    end
    $display("MEASURE phase=programs latency_spread=%0d", spread);
    if (spread > 2) begin
      tb_error($sformatf("latency differs by %0d cycles between programs", spread));
    end
    check_stage_counters = 1'b1;
    finish();
  endtask

  task load_stage_program(int number);
    int unsigned ops [16];
    int unsigned data[ 4];
    for (int stage = 0; stage < 6; stage++) begin
      tb_prog_stage_enable(stage, int'(number != 0));
      if (number == 2) begin
        foreach (ops[k]) ops[k] = 0;
        foreach (data[k]) data[k] = 0;
        // counter in a free container, stateful count per queue
        ops[0] = tb_prog_op(3, 45 + stage, tb_prog_opnd(0, 45 + stage), tb_prog_opnd(2, 1), 0);
        ops[1] = tb_prog_op(8, 52, tb_prog_opnd(0, 52), tb_prog_opnd(0, 67), 0);
        tb_prog_program(stage, 1, ops, 1, 0);
        tb_prog_sal_ctrl(stage, 65, 53, 1, 0, 0);
        tb_prog_sal_instr(stage, 0, tb_prog_sal_word(0, 0, tb_prog_opnd(2, 1), 2, 0, 0, 0, 0, 1));
        tb_prog_stage_default(stage, 1, data);
      end
    end
    send_program();
  endtask

  task test_time_wrap();
    standard_setup("time_wrap");
    // Time jumps to just before the 48-bit wrap, so the frames cross it
    env.set_time((64'd1 << 48) - 64'd600);
    wait_cycles(2);
    env.tm.gap_out_pct = 50;
    send_frames(0, frame_count);
    finish();
  endtask

  // --------------------------------------------------------------------------
  // Reset in mid-traffic
  // --------------------------------------------------------------------------
  task test_reset_mid();
    tb_axil_req req;
    tb_frame    frame;
    int         half;
    env.gate.enable           = 1'b1;
    env.axil.start_into_reset = 1'b1;
    standard_setup("reset_mid");
    half = frame_count / 2;
    env.axil.delay_max = 0;

    // First reset: input and output both in mid-frame. The cut input frame
    // carries on, so its tail arrives after the sweep and is discarded.
    send_frames(0, half);
    wait_mid_frames();
    present_at_fall(4);
    wait_last_reset_cycle();
    env.axil.outstanding = 1;
    req = env.axil.write(REG_NODE_ID, 32'h11223344);
    wait_reset_done();
    check_first_access(req);
    wait_until_sweep_end();
    $display("MEASURE reset_sweep_cycles=%0d", env.sweep_end - env.reset_end);
    if (env.sweep_end - env.reset_end < 64'(SWEEP_CYCLES) ||
        env.sweep_end - env.reset_end > 64'(SWEEP_CYCLES + 16)) begin
      tb_error($sformatf("reset sweep took %0d cycles", env.sweep_end - env.reset_end));
    end
    wait_quiet();
    if (env.outputs_cut == 0 || env.mac.cut_frames == 0) begin
      tb_error("the reset did not cut an output frame");
    end
    if (env.tm.discarded_beats == 0) begin
      tb_error("no tail beat arrived after the reset");
    end
    load_default_program();
    send_frames(half, frame_count - half);
    wait_quiet();

    // Second reset: the cut input frame is dropped, and a new frame and a
    // register write are presented in the first cycle after reset
    env.tm.abandon_on_reset = 1'b1;
    send_frames(0, half);
    wait_mid_frames();
    env.tm.hold = 1'b1;
    present_at_fall(3);
    wait_last_reset_cycle();
    env.axil.outstanding = 1;
    frame = make_frame(half);
    frame.not_before = cycle + 1;
    env.tm.queue.push_front(frame);
    env.tm.hold = 1'b0;
    req = env.axil.write(REG_NODE_ID, 32'h55667788);
    wait_reset_done();
    check_first_access(req);
    wait_until_sweep_end();
    wait_quiet();
    if (frame.first_cycle != env.sweep_end) begin
      tb_error($sformatf(
               "frame waiting since the first cycle after reset accepted in %0d, sweep ended in %0d",
               frame.first_cycle,
               env.sweep_end
               ));
    end
    env.gate.report("reset_mid");
    finish();
  endtask

  // Returns in the last cycle of a requested reset
  task wait_last_reset_cycle();
    while (!(env.in_reset && env.reset_left == 0 && !env.rst_n_next) && !stop_request) begin
      @(tick);
    end
  endtask

  // The input frame must still have beats to send after the reset begins,
  // so that its tail arrives after the sweep whatever the output timing
  task wait_mid_frames();
    int limit = 0;
    while (!(env.mac.in_frame && env.tm.open != null && env.tm.sending != null &&
             env.tm.sending.beat_data.size() - env.tm.beat > 3) &&
           limit < 20000 && !stop_request) begin
      @(tick);
      limit++;
    end
    if (limit >= 20000) begin
      tb_error("input and output never both in mid-frame");
    end
  endtask

  task wait_until_sweep_end();
    while (env.sweep_wait && !stop_request) begin
      @(tick);
    end
  endtask

  task check_first_access(tb_axil_req req);
    wait_req(req);
    if (req.issue_cycle != env.reset_end) begin
      tb_error($sformatf(
               "register write presented in cycle %0d, reset ended in %0d",
               req.issue_cycle,
               env.reset_end
               ));
    end
    if (req.lost) begin
      tb_error("register write issued in reset was lost");
    end else begin
      $display("MEASURE first_access_response_cycles=%0d", req.done_cycle - env.reset_end + 1);
      if (req.done_cycle - env.reset_end > 32) begin
        tb_error("register write after reset waited too long");
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Averages across utilization intervals
  // --------------------------------------------------------------------------
  task test_util_qavg(string kind);
    int rounds;
    int size;
    standard_setup(kind);
    rounds = int'(tb_meta(-1, "rounds", 1));
    size   = frame_count / rounds;

    // The interval running at reset keeps its reset length
    while (env.intervals_done < 1 && !stop_request) begin
      idle_cycles(1000);
    end
    for (int round = 0; round < rounds; round++) begin
      send_frames(round * size, size);
      wait_quiet();
      idle_cycles(700);
    end
    finish();
  endtask

  // Waits while keeping the register interface busy for the watchdog
  task idle_cycles(int cycles);
    bit [31:0] value;
    for (int waited = 0; waited < cycles && !stop_request; waited += 100) begin
      reg_read(REG_ID, value);
      wait_cycles(100);
    end
  endtask

  // --------------------------------------------------------------------------
  // Match-action stages
  // --------------------------------------------------------------------------
  task test_stages();
    int half;
    standard_setup("stages");
    load_stage_tables();
    half = frame_count / 2;
    send_frames(0, half);
    wait_quiet();

    // Frames on one stateful index while the output stalls
    env.mac.ready_pct  = 30;
    env.tm.gap_out_pct = 10;
    send_frames(half, frame_count - half);
    wait_quiet();
    env.mac.ready_pct = 100;

    // Stateful registers as the frames left them
    for (int stage = 0; stage < 6; stage++) begin
      for (int index = 0; index < 4; index++) begin
        read_table(4, stage, index, 2);
      end
    end
    check_stage_counters = 1'b1;
    finish();
  endtask

  task read_table(int table_code, int stage, int index, int words);
    bit [31:0] value;
    tb_prog_clear();
    tb_prog_table_read(table_code, stage, index);
    send_program();
    reg_read(REG_TBL_STATUS, value, 1'b1, 32'h1E);
    for (int w = 0; w < words; w++) begin
      reg_read(REG_TBL_RDATA + 16'(4 * w), value);
    end
  endtask

  // Each stage: exact match on the IPv4 destination, ternary match on the
  // queue, a stateful count per queue shown in the User word
  task load_stage_tables();
    int unsigned em_sel  [ 4];
    int unsigned em_mask [ 4];
    int unsigned tcm_sel [ 4];
    int unsigned tcm_mask[ 4];
    int unsigned data    [ 4];
    int unsigned key     [ 4];
    int unsigned value   [ 4];
    int unsigned ops     [16];
    tb_prog_clear();
    tb_prog_em_clear();
    em_sel   = '{10, 127, 127, 127};
    em_mask  = '{0, 0, 0, 32'hFFFF_FFFF};
    tcm_sel  = '{65, 127, 127, 127};
    tcm_mask = '{0, 0, 0, 32'h3F};
    for (int stage = 0; stage < mi_pkg::NUM_STAGES; stage++) begin
      tb_prog_stage_enable(stage, 1);
      tb_prog_stage_keys(stage, em_sel, em_mask, tcm_sel, tcm_mask);

      // Exact-match hit: set, add, decrement the TTL in the first stage
      foreach (ops[k]) ops[k] = 0;
      ops[0] = tb_prog_op(1, 45, 0, tb_prog_opnd(1, 0), 0);
      ops[1] = tb_prog_op(3, 46, tb_prog_opnd(0, 46), tb_prog_opnd(2, 1), 0);
      ops[2] = tb_prog_op(4, 8, tb_prog_opnd(0, 8), tb_prog_opnd(1, 1), 0);
      tb_prog_program(stage, 1, ops, 1, 0);

      // Ternary hit: maximum, predicates and predicated writes
      foreach (ops[k]) ops[k] = 0;
      ops[0] = tb_prog_op(8, 46, tb_prog_opnd(0, 46), tb_prog_opnd(0, 67), 0);
      ops[1] = tb_prog_op(9, 0, tb_prog_opnd(2, 7), tb_prog_opnd(2, 5), 0);
      ops[2] = tb_prog_op(1, 48, 0, tb_prog_opnd(2, 99), 8);
      ops[3] = tb_prog_op(1, 48, 0, tb_prog_opnd(2, 77), 9);
      ops[4] = tb_prog_op(6, 49, tb_prog_opnd(0, 67), tb_prog_opnd(2, 3), 1);
      tb_prog_program(stage, 2, ops, 1, 1);

      // Miss of both tables
      foreach (ops[k]) ops[k] = 0;
      ops[0] = tb_prog_op(1, 49, 0, tb_prog_opnd(1, 0), 0);
      ops[1] = tb_prog_op(3, 50, tb_prog_opnd(0, 50), tb_prog_opnd(2, 3), 2);
      ops[2] = tb_prog_op(7, 51, tb_prog_opnd(0, 67), tb_prog_opnd(0, 66), 0);
      tb_prog_program(stage, 3, ops, 0, 0);

      tb_prog_sal_ctrl(stage, 65, 47, 1, 0, 1);
      tb_prog_sal_instr(stage, 0, tb_prog_sal_word(
                        0, 0, tb_prog_opnd(2, 1), 2, 0, tb_prog_opnd(0, 67), 5, 0, 1));
      tb_prog_sal_instr(
          stage, 1, tb_prog_sal_word(
          tb_prog_opnd(2, 64), 3, tb_prog_opnd(2, 2), 2, 6, tb_prog_opnd(0, 66), 4, 1, 3));
      data = '{32'h55, 0, 0, 0};
      tb_prog_stage_default(stage, 3, data);

      for (int k = 0; k < 4; k++) begin
        key  = '{0, 0, 0, 32'h0A09_0000 + k};
        data = '{32'h100 * (stage + 1) + k, (stage == 0) ? 32'h0100_0000 : 0, 0, 0};
        if (tb_prog_em_insert(stage, key, 1, data) != 0) begin
          tb_error("exact-match insert failed");
        end
      end
      value = '{0, 0, 0, 1};
      data  = '{32'h200 + stage, 0, 0, 0};
      tb_prog_tcam(stage, 0, value, tcm_mask, 1, 2, data);
      value = '{0, 0, 0, 3};
      tb_prog_tcam(stage, 1, value, tcm_mask, 1, 2, data);
    end
    send_program();
  endtask

  // --------------------------------------------------------------------------
  // Flow watch and reports
  // --------------------------------------------------------------------------
  task test_reports();
    standard_setup("reports");
    load_stage_tables();
    configure_reports();
    env.tm.gap_out_pct = 30;
    send_frames(0, frame_count);
    wait_quiet();
    check_stage_counters = 1'b1;
    finish();
  endtask

  // Reports offered far above the token rate of their collector. Every frame
  // reports to collector 1, whose bucket is full at the start, so the report
  // beats that leave are the burst plus the tokens earned between the first
  // and the last frame's egress time. The generator gives the rate and the
  // bucket size. The report_rate_burst tests make every report one length
  // and the bucket exactly that long, so nearly every report is offered in
  // the cycle in which its bucket fills.
  task test_report_rate();
    int unsigned rate;
    int unsigned burst;
    int          report_beats;
    int          repeats;
    tb_frame     first;
    tb_frame     last;
    real         elapsed;
    real         expected;
    real         deviation;
    int unsigned dropped;
    int unsigned reports;
    longint      beats;
    standard_setup(name);
    load_stage_tables();
    configure_reports();
    rate         = 32'(tb_meta(-1, "rate", 0));
    burst        = 32'(tb_meta(-1, "burst", 0));
    report_beats = int'(tb_meta(-1, "report_beats", 0));
    if (rate == 0 || burst == 0) begin
      tb_error("the frame generator gives no rate or bucket size");
    end
    for (int collector = 0; collector < 4; collector++) begin
      bit [15:0] base_addr = REG_RPT_BASE + 16'(collector) * REG_RPT_STRIDE;
      reg_write(base_addr + REG_RPT_RATE, rate);
      reg_write(base_addr + REG_RPT_BURST, burst);
    end
    idle_cycles(200);
    begin_report_subset();
    reports = env.reports_checked;
    beats   = env.col.beats;
    repeats = int'(tb_meta(-1, "repeat", 1000));
    for (int i = 0; i < repeats && !stop_request; i++) begin
      last = make_frame(i % frame_count);
      if (i == 0) first = last;
      env.tm.push(last);

      // Keep the traffic manager queue short
      while (env.tm.queue.size() > 64 && !stop_request) @(tick);
    end
    end_report_subset(0, dropped);
    reports = env.reports_checked - reports;
    beats   = env.col.beats - beats;

    elapsed  = real'(last.egress_time - first.egress_time);
    expected = real'(burst) + elapsed * real'(rate) / 4294967296.0;
    deviation = 100.0 * (real'(beats) - expected) / expected;
    $display(
        "MEASURE %s frames=%0d offered=%0d reports=%0d dropped=%0d beats=%0d expected_beats=%0.1f deviation_pct=%0.3f",
        name, repeats, reports + dropped, reports, dropped, beats, expected, deviation);
    if (dropped <= reports) begin
      tb_error($sformatf(
               "%0d reports offered, not well above the %0d the rate allows", reports + dropped,
               reports));
    end
    if (report_beats > 0 && (reports + dropped != repeats || beats != reports * report_beats)) begin
      tb_error($sformatf(
               "%0d reports offered for %0d frames, %0d beats in %0d reports of %0d beats",
               reports + dropped,
               repeats,
               beats,
               reports,
               report_beats
               ));
    end
    if (deviation > 1.0 || deviation < -1.0) begin
      tb_error($sformatf("%0d report beats, %0.1f expected at the set rate", beats, expected));
    end
    finish();
  endtask

  task configure_reports();
    int unsigned ops [16];
    int unsigned data[ 4];
    for (int collector = 0; collector < 4; collector++) begin
      bit [15:0] base_addr = REG_RPT_BASE + 16'(collector) * REG_RPT_STRIDE;
      for (int word = 0; word < 11; word++) begin
        reg_write(base_addr + 16'(4 * word), 32'(tb_meta(
                  -1, $sformatf("template%0d_%0d", collector, word), 0)));
      end
      reg_write(base_addr + REG_RPT_RATE, 32'hFFFF_FFFF);
      reg_write(base_addr + REG_RPT_BURST, 32'hFF);
    end
    reg_write(REG_FW_HASH_SEL, 32'h8000_000A);
    reg_write(REG_FW_HASH_SEL + 16'd4, 32'h8000_0009);
    reg_write(REG_FW_LAT_SHIFT, 32'd8);
    reg_write(REG_FW_LAT_SHIFT + 16'd4, 32'd12);
    reg_write(REG_FW_LAT_SHIFT + 16'd8, 32'd2);
    reg_write(REG_FW_LAT_SHIFT + 16'd12, 32'd1);
    reg_write(REG_FW_REFRESH, 32'(tb_meta(-1, "fw_refresh", 0)));
    reg_write(REG_FW_TIME_SHIFT, 32'd4);
    reg_write(REG_IRQ_ENABLE, 32'h3F);

    // Hysteresis on the depth of queue 1 and the latency of queue 2
    tb_prog_clear();
    begin
      int unsigned words[17];
      foreach (words[k]) words[k] = 0;
      words[0] = 5000;
      words[1] = 500;
      words[2] = 32'h0C;
      tb_prog_table_write(6, 0, 1, words, 3);
      words[0] = 100000;
      words[1] = 2000;
      words[2] = 32'h08;
      tb_prog_table_write(6, 0, 2, words, 3);
    end

    // The last stage turns on the flow watch and picks the collector
    foreach (ops[k]) ops[k] = 0;
    ops[0] = tb_prog_op(9, 0, tb_prog_opnd(1, 0), tb_prog_opnd(1, 1), 0);
    tb_prog_program(mi_pkg::NUM_STAGES - 1, 4, ops, 0, 0);
    data = '{32'hF00, 32'h800 | (32'(tb_meta(-1, "collector", 1)) << 8), 0, 0};
    tb_prog_stage_default(mi_pkg::NUM_STAGES - 1, 4, data);
    send_program();
    reg_write(REG_CTRL, 32'h3);
  endtask

  // --------------------------------------------------------------------------
  // Register interface
  // --------------------------------------------------------------------------
  task test_axil();
    bit [31:0] value;
    tb_axil_req reqs[$];
    bit [15:0] mapped[$];
    bit [15:0] unmapped[$];
    env.open_captures(base);
    wait_reset_done();

    // Reset values and identification, from the first cycle after reset
    reg_read(REG_ID, value);
    reg_read(REG_VERSION, value);
    mapped = '{
        REG_CTRL,
        REG_IRQ_ENABLE,
        REG_SCRUB_INTERVAL,
        REG_RUNT_LIMIT,
        REG_GIANT_LIMIT,
        REG_TBL_INDEX,
        REG_TBL_WDATA,
        REG_TBL_WDATA + 16'd64,
        REG_NODE_ID,
        REG_QAVG_K,
        REG_UTIL_K,
        REG_UTIL_INTERVAL,
        REG_TMD_USER_CONT,
        REG_REPORT_BITMAP,
        REG_SINK_PORTS,
        REG_MTU,
        REG_MTU + 16'd28
    };
    unmapped = '{
        16'h0028,
        16'h00FC,
        16'h0108,
        16'h0200,
        16'h030C,
        16'h0448,
        16'h0700,
        16'h0C00,
        16'h4000,
        16'h8000,
        16'hFFFC
    };
    foreach (mapped[i]) reg_read(mapped[i], value, 1'b1);
    wait_sweep();

    // No table RAM has logged an error after the sweep, with no error made
    reg_read(REG_ECC_UNCORR, value);
    for (int ram = 0; ram < 31; ram++) begin
      reg_read(REG_ECC_LOG + 16'(16 * ram), value);
      reg_read(REG_ECC_LOG + 16'(16 * ram) + 16'd4, value);
    end

    // Writes and reads back, then partial strobes and unmapped addresses
    foreach (mapped[i]) begin
      reg_write(mapped[i], $urandom());
      reg_read(mapped[i], value);
    end
    foreach (mapped[i]) begin
      reg_write(mapped[i], $urandom(), 4'($urandom_range(14, 1)));
      reg_read(mapped[i], value);
    end
    foreach (unmapped[i]) begin
      reg_write(unmapped[i], $urandom());
      reg_read(unmapped[i], value);
    end
    reg_write(REG_ID, 32'hFFFF_FFFF);
    reg_read(REG_ID, value);

    // Random delays, random ready, then back-to-back with two outstanding.
    // Writes and reads of a round go to different registers, because a read
    // beside a write of the same register has a free order.
    for (int round = 0; round < 3; round++) begin
      bit [15:0] written [$];
      bit [15:0] readable[$];
      env.axil.delay_max   = (round == 0) ? 4 : 0;
      env.axil.ready_pct   = (round == 1) ? 40 : 100;
      env.axil.outstanding = (round == 2) ? 2 : 1;
      foreach (mapped[i]) begin
        if ($urandom_range(1) == 1) written.push_back(mapped[i]);
        else readable.push_back(mapped[i]);
      end
      for (int i = 0; i < 40; i++) begin
        if ($urandom_range(1) == 1 && written.size() > 0) begin
          reqs.push_back(env.axil.write(written[$urandom_range(written.size()-1)], $urandom()));
        end else if (readable.size() > 0) begin
          reqs.push_back(env.axil.read(readable[$urandom_range(readable.size()-1)]));
        end
      end
      foreach (reqs[i]) wait_req(reqs[i]);
      reqs.delete();
      foreach (written[i]) reg_read(written[i], value);
    end
    env.axil.delay_max   = 0;
    env.axil.ready_pct   = 100;
    env.axil.outstanding = 1;

    // Parse bank rules: the active bank refuses writes
    reg_read(REG_STATUS, value, 1'b1, 32'h2);
    reg_write(REG_BANK_BASE + (value[STATUS_ACTIVE_BANK] ? 16'h1000 : 16'h0), 32'h1);
    reg_write(REG_BANK_BASE + (value[STATUS_ACTIVE_BANK] ? 16'h0 : 16'h1000) + 16'h904, 32'h1);
    reg_write(REG_COUNTER_CLEAR, 32'h1);
    finish();
  endtask

  `include "tb_test_fw.svh"
  `include "tb_test_reset.svh"
  `include "tb_test_reset_first.svh"
  `include "tb_test_late.svh"
  `include "tb_test_rate.svh"
  `include "tb_test_hyst.svh"
  `include "tb_test_ecc.svh"
  `include "tb_test_ageing.svh"
  `include "tb_test_map.svh"
  `include "tb_test_refuse.svh"
  `include "tb_test_ecc_race.svh"
  `include "tb_test_ecc_meet.svh"
  `include "tb_test_reduced.svh"
  `include "tb_test_fill.svh"
  `include "tb_test_fw_gap.svh"
  `include "tb_test_index.svh"
  `include "tb_test_sal.svh"
  `include "tb_test_shim.svh"
  `include "tb_test_rules.svh"
  `include "tb_test_sink.svh"
  `include "tb_test_sink_rpt.svh"

endclass
