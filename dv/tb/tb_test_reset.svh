// ============================================================================
// tb_test_reset.svh : resets landing under full traffic
// ============================================================================

  // ==========================================================================
  // State of the background activity
  // ==========================================================================

  localparam int RESET_WINDOW = 96;
  localparam int SWITCH_AIM_FIRST = 24;
  localparam int SWITCH_AIM_LAST = 64;
  localparam int RESET_ROUNDS = 2;
  localparam int CHECK_FRAMES = 40;

  bit     background_stop;
  int     background_running;
  longint sweep_expected;
  int     next_traffic;
  int     table_commands_done;
  bit     table_command_open;
  bit     cut_round;
  int     resets_cutting_frame;
  int     resets_cutting_report;
  bit     switch_pending_seen;
  int     reset_rounds;

  // Activity found in flight at each reset, summed over the rounds
  int     resets_with_input;
  int     resets_with_output;
  int     resets_with_report;
  int     resets_with_table;
  int     resets_with_switch;
  int     resets_with_axil;

  // Accesses presented in the first cycle of a reset
  tb_axil_req fall_write;
  tb_axil_req fall_read;

  // ==========================================================================
  // Test
  // ==========================================================================

  task test_reset_mid_report();
    int rounds;
    env.gate.enable           = 1'b1;
    env.axil.start_into_reset = 1'b1;
    standard_setup("reset_mid_report");
    sweep_expected = env.sweep_end - env.reset_end;
    $display("MEASURE power_on_sweep_cycles=%0d", sweep_expected);
    if (!$value$plusargs("RESETS=%d", rounds)) rounds = RESET_ROUNDS;
    reset_rounds = rounds;
    load_reset_program();
    send_frames(0, CHECK_FRAMES);
    next_traffic = CHECK_FRAMES;
    wait_quiet();

    for (int round = 0; round < rounds && !stop_request; round++) begin
      reset_round(round);
    end

    $display("MEASURE resets=%0d with input %0d, output %0d, report %0d in flight", rounds,
             resets_with_input, resets_with_output, resets_with_report);
    $display("MEASURE resets=%0d with table command %0d, bank switch %0d, register access %0d",
             rounds, resets_with_table, resets_with_switch, resets_with_axil);
    $display("MEASURE resets=%0d cutting output frame %0d, report %0d, cut reports dropped %0d",
             rounds, resets_cutting_frame, resets_cutting_report, env.col.cut_frames);
    if (resets_with_input == 0 || resets_with_output == 0 || resets_with_report == 0 ||
        resets_with_table == 0 || resets_with_switch == 0 || resets_with_axil == 0) begin
      tb_error("some activity was in flight at none of the resets");
    end
    if (resets_cutting_report == 0 || env.col.cut_frames == 0 || env.mac.cut_frames == 0) begin
      tb_error("no reset cut a frame and a report that the sinks then dropped");
    end
    env.gate.report("reset_mid_report");
    check_fall_traffic();
    finish();
  endtask

  // Stage tables, flow watch, reports, and a scrub slot every 16 cycles
  task load_reset_program();
    load_stage_tables();
    configure_reports();
    reg_write(REG_SCRUB_INTERVAL, 32'd16);
    reg_write(REG_CTRL, 32'h7);
  endtask

  // ==========================================================================
  // One reset under traffic, then the first accesses and a checked batch
  // ==========================================================================

  task reset_round(int round);
    tb_axil_req first_write;
    tb_axil_req first_read;
    tb_axil_req sweep_write;
    tb_axil_req sweep_read;
    tb_axil_req switch_req;
    tb_frame    first_frame;
    int         reset_delay;
    int         reset_length;
    bit [31:0]  node_id;

    // Shaping of the round. The first round stalls the collector so that
    // the reset cuts a report, and its report FIFO may then drop reports,
    // which the model cannot predict.
    cut_round               = round == 0;
    env.tm.gap_in_pct       = $urandom_range(20);
    env.tm.gap_out_pct      = $urandom_range(40);
    env.tm.gap_max          = 4;
    env.mac.ready_pct       = cut_round ? 50 : $urandom_range(100, 60);
    env.col.ready_pct       = cut_round ? 30 : 100;
    env.report_exact        = !cut_round;
    env.tm.abandon_on_reset = 1'b1;
    env.axil.delay_max      = $urandom_range(2);

    // The last round keeps the MAC ready when no earlier fall of the reset
    // met it ready, because the random ready above can miss every fall
    if (round == reset_rounds - 1 && !cut_round && env.gate.partner_at_fall[PORT_M] == 0) begin
      env.mac.ready_pct = 100;
    end

    // Frames, table commands and register accesses in the background
    background_stop     = 1'b0;
    background_running  = 3;
    table_command_open  = 1'b0;
    switch_pending_seen = 1'b0;
    fork
      feed_frames();
      table_command_loop();
      register_access_loop();
    join_none

    // Default parse program into the inactive bank, then the switch
    wait_cycles($urandom_range(300, 20));
    write_inactive_bank();
    reset_delay  = $urandom_range(RESET_WINDOW);

    // The last round aims its reset inside the pending bank switch when no
    // earlier reset met one, because a random delay can miss the switch
    if (round == reset_rounds - 1 && resets_with_switch == 0) begin
      reset_delay = $urandom_range(SWITCH_AIM_LAST, SWITCH_AIM_FIRST);
    end
    reset_length = $urandom_range(8, 2);
    switch_req   = env.axil.write(REG_BANK_SWITCH, 32'h1);
    while (switch_req.issue_cycle == 0 && !stop_request) @(tick);
    watch_switch(reset_delay);
    if (cut_round) begin
      wait_both_stalled();
      hold_responses();
    end

    // A table command spends most of its time in register writes, each
    // four register-bus cycles long, so the last round aims its reset at an
    // open command when no earlier reset met one
    if (round == reset_rounds - 1 && resets_with_table == 0) begin
      wait_table_command(RESET_WINDOW);
    end

    // Reset, with the input held from starting another frame
    background_stop = 1'b1;
    env.tm.hold     = 1'b1;
    present_at_fall(reset_length);
    while (env.rst_n_next && !stop_request) @(tick);
    note_in_flight(round, reset_length, switch_req);

    // Last reset cycle: queued work is dropped, and every port gets an access
    // in the first cycle after reset or after the sweep
    wait_last_reset_cycle();
    drop_queued_requests();
    env.tm.queue.delete();
    first_frame            = make_frame(next_traffic % frame_count);
    first_frame.not_before = cycle + 1;
    env.tm.queue.push_front(first_frame);
    env.tm.hold          = 1'b0;
    env.mac.ready_pct    = 100;
    env.col.ready_pct    = 100;
    env.axil.ready_pct   = 100;
    env.axil.outstanding = 1;
    env.report_exact     = 1'b1;
    node_id           = $urandom();
    first_write       = env.axil.write(REG_NODE_ID, node_id);
    first_read        = env.axil.read(REG_GIANT_LIMIT);
    wait_reset_done();
    check_issue("register write after reset", first_write, env.reset_end);
    check_issue("register read after reset", first_read, env.reset_end);

    wait_until_cycle(env.reset_end + sweep_expected - 1);
    sweep_write = env.axil.write(REG_MTU, 32'(9216 - round));
    sweep_read  = env.axil.read(REG_NODE_ID);
    wait_until_sweep_end();
    $display("MEASURE round=%0d reset_sweep_cycles=%0d", round, env.sweep_end - env.reset_end);
    if (env.sweep_end - env.reset_end != sweep_expected) begin
      tb_error($sformatf("reset sweep took %0d cycles, %0d after power-on",
                         env.sweep_end - env.reset_end, sweep_expected));
    end
    check_issue("register write after the sweep", sweep_write, env.sweep_end);
    check_issue("register read after the sweep", sweep_read, env.sweep_end);
    wait_quiet();
    if (first_frame.first_cycle != env.sweep_end) begin
      tb_error($sformatf("frame waiting since reset accepted in %0d, sweep ended in %0d",
                         first_frame.first_cycle, env.sweep_end));
    end
    while (background_running > 0 && !stop_request) @(tick);

    // Program again and check a batch against the model
    env.axil.delay_max = 0;
    load_default_program();
    configure_from_meta();
    load_reset_program();
    send_frames(next_traffic % frame_count, CHECK_FRAMES);
    next_traffic += CHECK_FRAMES;
    wait_quiet();
  endtask

  task check_issue(string what, tb_axil_req req, longint expected);
    wait_req(req);
    if (req.issue_cycle != expected) begin
      tb_error($sformatf("%s presented in cycle %0d, %0d expected", what, req.issue_cycle,
                         expected));
    end
    if (req.lost) begin
      tb_error($sformatf("%s got no response", what));
    end
  endtask

  // Output and report streams both in mid-frame with ready low in the next
  // cycle, which is then held low into the reset
  task wait_both_stalled();
    for (int waited = 0; waited < 20000 && !stop_request; waited++) begin
      if (env.mac.in_frame && !env.mac.ready && env.col.in_frame && !env.col.ready) begin
        env.mac.ready_pct = 0;
        env.col.ready_pct = 0;
        return;
      end
      @(tick);
    end
    tb_error("output and report streams never both stalled in mid-frame");
  endtask

  // State in the first reset cycle, before the reset edge clears it
  function void note_in_flight(int round, int reset_length, tb_axil_req switch_req);
    bit input_open = env.tm.open != null;
    bit output_open = env.mac.in_frame || env.to_sample.size() > 0 || env.to_model.size() > 0 ||
        env.expect_out.size() > 0;
    bit report_open = env.col.in_frame || env.expect_rpt.size() > 0;
    bit switch_open = switch_req.issue_cycle != 0 &&
        (!switch_req.done || switch_req.lost || switch_pending_seen);
    bit axil_open = 1'b0;
    foreach (env.axil.write_flight[i]) begin
      if (env.axil.write_flight[i] != fall_write) axil_open = 1'b1;
    end
    foreach (env.axil.read_flight[i]) begin
      if (env.axil.read_flight[i] != fall_read) axil_open = 1'b1;
    end
    resets_with_input += int'(input_open);
    resets_with_output += int'(output_open);
    resets_with_report += int'(report_open);
    resets_with_table += int'(table_command_open);
    resets_with_switch += int'(switch_open);
    resets_with_axil += int'(axil_open);
    resets_cutting_frame += int'(env.mac.in_frame);
    resets_cutting_report += int'(env.col.in_frame);
    $display("MEASURE round=%0d reset in cycle %0d, %0d cycles after the switch write, %0d long",
             round, cycle, cycle - switch_req.issue_cycle, reset_length);
    $display("MEASURE round=%0d in flight: input %0d output %0d report %0d table %0d switch %0d axil %0d",
             round, input_open, output_open, report_open, table_command_open, switch_open,
             axil_open);
    $display("MEASURE round=%0d frames in flight %0d, reports expected %0d, table commands %0d",
             round, env.to_sample.size() + env.to_model.size() + env.expect_out.size(),
             env.expect_rpt.size(), table_commands_done);
  endfunction

  // Requests queued but not started are dropped, as a master sharing the
  // reset would drop them
  function void drop_queued_requests();
    foreach (env.axil.write_queue[i]) begin
      env.axil.write_queue[i].lost = 1'b1;
      env.axil.write_queue[i].done = 1'b1;
    end
    foreach (env.axil.read_queue[i]) begin
      env.axil.read_queue[i].lost = 1'b1;
      env.axil.read_queue[i].done = 1'b1;
    end
    env.axil.write_queue.delete();
    env.axil.read_queue.delete();
  endfunction

  // ==========================================================================
  // Background activity
  // ==========================================================================

  task feed_frames();
    while (!background_stop && !stop_request) begin
      while (env.tm.queue.size() < 2) begin
        env.tm.push(make_frame(next_traffic % frame_count));
        next_traffic++;
      end
      @(tick);
    end
    background_running--;
  endtask

  // Table commands that frames do not see: reads of programs, ternary and
  // exact-match entries, and writes of an invalid ternary entry
  task table_command_loop();
    tb_axil_req command;
    bit  [31:0] value;
    while (!background_stop && !stop_request) begin
      int kind = $urandom_range(3);
      int stage = $urandom_range(mi_pkg::NUM_STAGES - 1);
      int index;
      int table_code;
      case (kind)
        0: begin
          table_code = 3;
          index      = $urandom_range(4, 1);
        end
        1: begin
          table_code = 1;
          index      = $urandom_range(1);
        end
        2: begin
          table_code = 0;
          index      = ($urandom_range(1) << 16) | ($urandom_range(mi_pkg::EM_ROWS - 1) << 7) |
              $urandom_range(4);
        end
        default: begin
          table_code = 1;
          index      = mi_pkg::TCM_ENTRIES - 1;
        end
      endcase
      reg_write(REG_TBL_INDEX, 32'(index));
      if (kind == 3) begin
        for (int w = 0; w < 8 && !background_stop; w++) begin
          reg_write(REG_TBL_WDATA + 16'(4 * w), $urandom());
        end
        reg_write(REG_TBL_WDATA + 16'd32, 32'h0);
      end
      if (background_stop) break;

      command = env.axil.write(REG_TBL_CMD, {21'b0, 3'(stage), 4'(table_code), 2'b0, 2'(kind == 3)});
      wait_req(command);
      if (command.lost) break;
      table_command_open = 1'b1;
      poll_table_idle();
      if (table_command_open) break;
      table_commands_done++;

      reg_read(REG_TBL_STATUS, value, 1'b1, 32'h1E);
      for (int w = 0; w < 3 && kind != 3 && !background_stop; w++) begin
        reg_read(REG_TBL_RDATA + 16'(4 * w), value);
      end
    end
    background_running--;
  endtask

  // Clears the open flag once busy is seen low
  task poll_table_idle();
    tb_axil_req req;
    for (int i = 0; i < poll_limit && !stop_request; i++) begin
      req = env.axil.read(REG_TBL_STATUS, 1'b0);
      wait_req(req);
      if (req.lost) return;
      if (!req.rdata[TBL_STATUS_BUSY]) begin
        table_command_open = 1'b0;
        return;
      end
    end
    tb_error("TBL_STATUS.busy did not clear under traffic");
  endtask

  // Reads of registers that frames do not change, writes of ones they do
  // not read
  task register_access_loop();
    bit [15:0] readable[9] = '{
        REG_ID,
        REG_VERSION,
        REG_NODE_ID,
        REG_GIANT_LIMIT,
        REG_RUNT_LIMIT,
        REG_MTU,
        REG_MTU + 16'd12,
        REG_TMD_USER_CONT,
        REG_FW_LAT_SHIFT
    };
    bit [31:0] value;
    bit [31:0] scrub;
    while (!background_stop && !stop_request) begin
      case ($urandom_range(3))
        0: begin
          scrub = 32'($urandom_range(40, 16));
          reg_write(REG_SCRUB_INTERVAL, scrub);
        end
        1: reg_write(REG_IRQ_ENABLE, 32'($urandom_range(63)));
        2: reg_read(REG_SCRUB_INTERVAL, value);
        default: reg_read(readable[$urandom_range(8)], value);
      endcase
      wait_cycles($urandom_range(12));
    end
    background_running--;
  endtask

  // Inactive bank written under traffic, no switch yet
  task write_inactive_bank();
    bit [31:0] status;
    reg_read(REG_STATUS, status, 1'b0);
    tb_prog_clear();
    tb_prog_default_parse(status[STATUS_ACTIVE_BANK] ? 0 : 1, shim_port, dscp_value, dscp_mask);
    send_program();
  endtask

  // STATUS is read until the reset, to learn whether the switch was pending
  // Up to the given number of cycles, until a table command is in flight
  task wait_table_command(int cycles);
    longint stop_cycle = cycle + longint'(cycles);
    while (!table_command_open && cycle < stop_cycle && !stop_request) @(tick);
  endtask

  task watch_switch(int cycles);
    tb_axil_req req;
    longint     stop_cycle = cycle + longint'(cycles);
    while (cycle < stop_cycle && !stop_request) begin
      if (req == null || req.done) begin
        if (req != null && !req.lost) begin
          switch_pending_seen = req.rdata[STATUS_SWITCH_PENDING];
        end
        req = env.axil.read(REG_STATUS, 1'b0);
      end
      @(tick);
    end
  endtask
