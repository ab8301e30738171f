// ============================================================================
// tb_test_reset_first.svh : first transfer on every port after a reset
// ============================================================================

  // ==========================================================================
  // Test
  // ==========================================================================

  // Power-on, then one reset under traffic of each length, and last a pulse
  // of one cycle followed one cycle later by a pulse of two. A pulse of one
  // cycle is shorter than the reset tree.
  localparam int FIRST_LENGTHS[5] = '{1, 2, 3, 7, 1};
  localparam int FIRST_AGAIN[5] = '{0, 0, 0, 0, 2};
  localparam int FIRST_BATCH = 24;

  // First transfers counted from the release (Datasheet, sections 12.3 and
  // 13.1): a write response 6 cycles after AW and W, a read response 6
  // cycles after AR, or 4 cycles after the response of a write ready in
  // the same cycle
  localparam int FIRST_B = PORT_OPEN + 6;
  localparam int FIRST_R_ALONE = PORT_OPEN + 6;
  localparam int FIRST_R_BEHIND = FIRST_B + 4;
  localparam int FIRST_LATENCY_MAX = 96;

  // Accesses presented from the release: a write and a read, a write alone
  // or a read alone
  localparam int FIRST_BOTH = 0;
  localparam int FIRST_WRITE = 1;
  localparam int FIRST_READ = 2;

  int first_fails;

  task test_reset_first();
    env.gate.enable           = 1'b1;
    env.axil.start_into_reset = 1'b1;
    env.tm.abandon_on_reset   = 1'b1;
    env.report_exact          = 1'b1;
    env.open_captures(base);
    void'(generate_frames("reset_mid_report"));
    next_traffic = 0;

    // First accesses after the power-on reset
    first_accesses(-1, FIRST_BOTH);

    foreach (FIRST_LENGTHS[round]) begin
      if (stop_request) break;
      traffic_then_reset(round, FIRST_LENGTHS[round], FIRST_AGAIN[round]);
      first_accesses(round, round % 3);
    end

    env.gate.report("reset_first");
    check_fall_traffic();
    if (first_fails > 0) begin
      tb_error($sformatf("%0d first transfers missed the cycle of the datasheet", first_fails));
    end
    finish();
  endtask

  // ==========================================================================
  // One release: register accesses and a frame presented from the first
  // cycle after it, then the first output frame and the first report
  // ==========================================================================

  task first_accesses(int round, int kind);
    tb_axil_req write_req;
    tb_axil_req read_req;
    tb_axil_req back_req;
    tb_frame    frame;
    tb_frame    batch_first;
    longint     released;
    int         latency;
    int         reports;
    bit [31:0]  node_id = $urandom();

    // Last reset cycle, which for a pulse of one cycle is also its first.
    // Work queued in reset is dropped.
    while ((env.reset_left > 0 || env.rst_n_next) && !stop_request) @(tick);
    drop_queued_requests();
    env.tm.queue.delete();
    env.tm.hold          = 1'b0;
    env.tm.gap_left      = 0;
    env.tm.gap_in_pct    = 0;
    env.tm.gap_out_pct   = 0;
    env.axil.delay_max   = 0;
    env.axil.outstanding = 1;
    env.axil.ready_pct   = 100;
    env.mac.ready_pct    = 100;
    env.col.ready_pct    = 100;
    env.report_exact     = 1'b1;
    frame                = make_frame(next_traffic % frame_count);
    frame.not_before     = cycle + 1;
    next_traffic++;
    env.tm.queue.push_front(frame);
    if (kind != FIRST_READ) write_req = env.axil.write(REG_NODE_ID, node_id);
    if (kind != FIRST_WRITE) read_req = env.axil.read(REG_GIANT_LIMIT);
    env.begin_phase($sformatf("first_%0d", round));
    wait_reset_done();
    released = env.reset_end;
    if ((write_req != null && write_req.issue_cycle != released) ||
        (read_req != null && read_req.issue_cycle != released) || env.tm.sending != frame ||
        env.tm.beat != 0 || !env.tm.valid) begin
      tb_error($sformatf("round %0d: a first access was not presented in cycle %0d", round,
                         released));
    end

    // Register write and read, each half on its own port
    if (write_req != null) begin
      wait_req(write_req);
      check_first(round, "AW", write_req.aw_cycle, released, PORT_OPEN, 1'b1);
      check_first(round, "W", write_req.w_cycle, released, PORT_OPEN, 1'b1);
      check_first(round, "B", write_req.offer_cycle, released, FIRST_B, 1'b1);
      if (write_req.lost) begin
        tb_error($sformatf("round %0d: the write presented at the release was lost", round));
      end
    end
    if (read_req != null) begin
      wait_req(read_req);
      check_first(round, "AR", read_req.perform_cycle, released, PORT_OPEN, 1'b1);
      check_first(round, "R", read_req.offer_cycle, released,
                  (kind == FIRST_BOTH) ? FIRST_R_BEHIND : FIRST_R_ALONE, 1'b1);
      if (read_req.lost) begin
        tb_error($sformatf("round %0d: the read presented at the release was lost", round));
      end
    end
    if (write_req != null) begin
      back_req = env.axil.read(REG_NODE_ID);
      wait_req(back_req);
      if (back_req.rdata != node_id) begin
        tb_error($sformatf("round %0d: NODE_ID reads 0x%08h after the first write of 0x%08h",
                           round, back_req.rdata, node_id));
      end
    end
    while (background_running > 0 && !stop_request) @(tick);

    // The frame waits for the sweep, and is the first to leave
    wait_until_sweep_end();
    wait_quiet();
    check_first(round, "s_axis", frame.first_cycle, released, OPEN_RELEASE[PORT_S], 1'b1);
    if (!env.latency_of_source.exists(frame.source)) begin
      tb_error($sformatf("round %0d: the frame presented at the release never left", round));
    end else begin
      latency = env.latency_of_source[frame.source];
      $display("MEASURE round=%0d first frame accepted %0d cycles after the release, out %0d later",
               round, frame.first_cycle - released, latency);
      if (env.gate.first_open[PORT_M] != frame.first_cycle + longint'(latency) ||
          env.mac.first_start != env.gate.first_open[PORT_M]) begin
        tb_error($sformatf("round %0d: first o_m_tvalid in cycle %0d, not the first frame's start",
                           round, env.gate.first_open[PORT_M]));
      end
      check_first(round, "m_axis", env.gate.first_open[PORT_M], released,
                  OPEN_RELEASE[PORT_S] + 1, 1'b0);
      if (latency > FIRST_LATENCY_MAX) begin
        tb_error($sformatf("round %0d: first frame out %0d cycles after it was accepted", round,
                           latency));
      end
    end

    // Programs, then the first report, of a frame of a checked batch
    reports = int'(env.reports_checked);
    load_default_program();
    configure_from_meta();
    load_reset_program();
    if (env.gate.first_open[PORT_RPT] >= 0) begin
      tb_error($sformatf("round %0d: o_r_tvalid in cycle %0d with no report possible", round,
                         env.gate.first_open[PORT_RPT]));
    end
    batch_first = make_frame(next_traffic % frame_count);
    env.tm.push(batch_first);
    send_frames((next_traffic + 1) % frame_count, FIRST_BATCH - 1);
    next_traffic += FIRST_BATCH;
    wait_quiet();
    if (int'(env.reports_checked) == reports) begin
      tb_error($sformatf("round %0d: no report after the release", round));
    end else begin
      $display("MEASURE round=%0d first report offered %0d cycles after the release", round,
               env.gate.first_open[PORT_RPT] - released);
      if (env.col.first_start != env.gate.first_open[PORT_RPT] ||
          env.gate.first_open[PORT_RPT] <= batch_first.first_cycle) begin
        tb_error($sformatf(
                 "round %0d: first o_r_tvalid in cycle %0d, no report start after frame %0d",
                 round, env.gate.first_open[PORT_RPT], batch_first.first_cycle));
      end
    end
  endtask

  // A transfer presented from the release must be taken exactly in the
  // cycle of the datasheet, and no first transfer may come earlier
  function void check_first(int round, string port, longint seen, longint released, int figure,
                            bit exact);
    longint due = released + longint'(figure);
    string  rule = exact ? "expected exactly" : "expected no earlier than";
    $display("MEASURE round=%0d %s first transfer %0d cycles after the release, datasheet %0d",
             round, port, seen - released, figure);
    if (seen <= 0 || seen < due || (exact && seen != due)) begin
      first_fails++;
      tb_error($sformatf(
               "round %0d: first %s transfer in cycle %0d, %0d after the release in %0d; %s %0d",
               round, port, seen, seen - released, released, rule, figure));
    end
  endfunction

  // ==========================================================================
  // Traffic on every port, then a reset of the given length
  // ==========================================================================

  // Odd rounds hold the output, report and response channels with ready
  // low into the reset, so that each offers a transfer as reset falls.
  // Even rounds let them run, with register accesses in the background.
  task traffic_then_reset(int round, int length, int again);
    bit stall = round % 2 == 1;

    // A limit away from its reset value, read first after the release
    reg_write(REG_GIANT_LIMIT, 32'(9000 + round));
    env.tm.gap_in_pct  = 0;
    env.tm.gap_out_pct = 10;
    env.mac.ready_pct  = 80;
    env.col.ready_pct  = stall ? 30 : 100;
    env.report_exact   = !stall;
    env.axil.delay_max = stall ? 0 : 1;

    background_stop    = 1'b0;
    background_running = stall ? 1 : 2;
    fork
      feed_frames();
    join_none
    if (!stall) begin
      fork
        register_access_loop();
      join_none
    end
    wait_cycles($urandom_range(400, 150));

    if (stall) begin
      wait_both_stalled();
      hold_responses();
    end

    // New accesses presented in the first reset cycle, beside any held
    background_stop = 1'b1;
    present_at_fall(length);
    while (env.rst_n_next && !stop_request) @(tick);
    $display("MEASURE round=%0d reset of %0d cycles from cycle %0d", round, length, cycle);

    // A second pulse after one cycle high, while the ports are still closed
    if (again > 0) begin
      while (!env.rst_n_next && !stop_request) @(tick);
      env.request_reset(again);
      @(tick);
      $display("MEASURE round=%0d reset of %0d cycles from cycle %0d", round, again, cycle);
    end
  endtask

  // Response channels held with ready low until each offers a response
  task hold_responses();
    env.axil.ready_pct   = 0;
    env.axil.outstanding = 3;
    void'(env.axil.write(REG_IRQ_ENABLE, 32'h3F, 4'hF, 1'b0));
    void'(env.axil.read(REG_ID, 1'b0));
    for (int waited = 0; waited < 400 && !stop_request; waited++) begin
      if (env.gate.prev_open[PORT_B] && env.gate.prev_open[PORT_R]) return;
      @(tick);
    end
    tb_error("write and read responses never both held before the reset");
  endtask

  // Reset requested, with a write and a read presented in its first cycle
  task present_at_fall(int length);
    env.axil.outstanding = 3;
    env.request_reset(length);
    fall_write = env.axil.write(REG_NODE_ID, $urandom(), 4'hF, 1'b0);
    fall_read  = env.axil.read(REG_NODE_ID, 1'b0);
  endtask

  // Every port must have met traffic at some fall of i_rst_n: its partner
  // driving, and for the output ports a transfer offered just before. The
  // interrupt has no partner.
  function void check_fall_traffic();
    foreach (env.gate.partner_at_fall[p]) begin
      if (p == PORT_IRQ) continue;
      if (env.gate.partner_at_fall[p] == 0) begin
        tb_error($sformatf("%s: no reset fell with traffic from the partner", PORT_NAMES[p]));
      end
      if (p >= PORT_B && env.gate.open_at_fall[p] == 0) begin
        tb_error($sformatf("%s: no reset fell with a transfer offered", PORT_NAMES[p]));
      end
    end
  endfunction
