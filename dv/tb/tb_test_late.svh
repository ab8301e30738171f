// ============================================================================
// tb_test_late.svh : late-errored giant frames
// ============================================================================

  localparam int REASON_NEW_FLOW = 2;
  localparam int REASON_EVICTION = 3;
  localparam int REPORT_REASON_BYTE = 43;
  localparam int FULL_INSERTION = 12;

  // Each group is one flow: a giant frame that ends after its header slot,
  // then good frames. Pairs of groups run with no shaping, idle cycles inside
  // frames, output backpressure, and both.
  task test_late_giant();
    tb_frame sent[$];
    int      groups;
    int      size;
    standard_setup("late_giant");
    load_stage_tables();
    configure_reports();
    reg_write(REG_GIANT_LIMIT, 32'(tb_meta(-1, "giant_limit", 9216)));
    groups = int'(tb_meta(-1, "groups", 0));
    size   = int'(tb_meta(-1, "group_size", 0));
    env.tm.gap_out_pct = 0;
    env.tm.gap_max     = 3;

    for (int group = 0; group < groups && !stop_request; group++) begin
      int shape = (group / 2) % 4;
      env.tm.gap_in_pct = shape[0] ? 50 : 0;
      env.mac.ready_pct = shape[1] ? 40 : 100;
      env.col.ready_pct = (shape == 3) ? 60 : 100;
      for (int member = 0; member < size; member++) begin
        tb_frame frame = make_frame(group * size + member);
        frame.label = $sformatf("%s/group%0d/shape%0d", frame.label, group, shape);
        env.tm.push(frame);
        sent.push_back(frame);
      end
      wait_quiet();
    end
    env.mac.ready_pct = 100;
    env.col.ready_pct = 100;

    // The expectations themselves, against the rules of the specification
    foreach (sent[i]) begin
      check_late_expectation(sent[i], tb_meta(sent[i].source, "flow_first", 0) != 0);
    end
    finish();
  endtask

  function void check_late_expectation(tb_frame frame, bit first);
    bit [7:0] reasons = 0;
    if (frame.exp_report && frame.exp_rpt.size() > REPORT_REASON_BYTE) begin
      reasons = frame.exp_rpt[REPORT_REASON_BYTE];
    end
    if (!frame.sampled) begin
      tb_error($sformatf("%s never reached the model", frame.describe()));
      return;
    end
    if (first) begin
      if (!frame.exp_err || !frame.exp_report || !reasons[REASON_NEW_FLOW] ||
          frame.exp_words != FULL_INSERTION) begin
        tb_error($sformatf(
                 "%s: model gives err %0d, report %0d, reasons 0x%02h, %0d words for a late giant",
                 frame.describe(), frame.exp_err, frame.exp_report, reasons, frame.exp_words));
      end
    end else if (frame.exp_err || reasons[REASON_NEW_FLOW] || reasons[REASON_EVICTION]) begin
      tb_error($sformatf("%s: model gives err %0d, reasons 0x%02h behind the giant of its flow",
                         frame.describe(), frame.exp_err, reasons));
    end
  endfunction

  // ==========================================================================
  // Frames past the received-length limit
  // ==========================================================================
  // The received length saturates at 16,383 bytes and the output follows
  // it (Datasheet, sections 3.1 and 3.3). A saturated frame is a giant under
  // the reset limit and under a limit of 16,383. The first frames carry no
  // IP header, so their header-path length is unknown. The others have an
  // IP length at or past 16,383, which saturates in MD_LENGTH (section 3.4).
  // A program copies MD_LENGTH and MD_STATUS over the destination address,
  // so both leave in the frame.
  localparam int LENGTH_PROGRAM = 1;

  task length_program();
    int unsigned ops [16];
    int unsigned data[ 4];
    tb_prog_clear();
    tb_prog_stage_enable(0, 1);
    foreach (ops[k]) ops[k] = 0;
    ops[0] = tb_prog_op(2, 0, tb_prog_opnd(0, int'(mi_pkg::MD_LENGTH)), tb_prog_opnd(3, 0), 0);
    ops[1] = tb_prog_op(2, 1, tb_prog_opnd(0, int'(mi_pkg::MD_STATUS)), tb_prog_opnd(3, 0), 0);
    tb_prog_program(0, LENGTH_PROGRAM, ops, 0, 0);
    data = '{0, 0, 0, 0};
    tb_prog_stage_default(0, LENGTH_PROGRAM, data);
    send_program();
  endtask

  task test_oversize();
    standard_setup("oversize");
    length_program();
    send_frames(0, frame_count);
    wait_quiet();
    reg_write(REG_GIANT_LIMIT, 32'(tb_meta(-1, "giant_limit", 16383)));
    send_frames(0, frame_count);
    finish();
  endtask

  // ==========================================================================
  // Output fields outside their beat
  // ==========================================================================
  // Data bytes outside the keep, the egress port and queue after the first
  // beat, and the error flag before the last beat must be zero (datasheet,
  // section 3.3), on frames with receive errors, insertion and extra beats,
  // under input gaps and output backpressure.
  task test_out_fields();
    standard_setup("rx_errors");
    env.tm.gap_in_pct  = 10;
    env.tm.gap_out_pct = 20;
    env.mac.ready_pct  = 70;
    send_frames(0, frame_count);
    wait_quiet();
    env.mac.ready_pct = 100;
    send_frames(0, frame_count);
    finish();
    $display("MEASURE out_fields beats=%0d", env.mac.rules_checked);
    if (env.mac.rules_checked == 0) begin
      tb_error("no output beat was checked");
    end
  endtask
