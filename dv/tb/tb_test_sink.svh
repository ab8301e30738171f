// ============================================================================
// tb_test_sink.svh : sink mode at the top level
// ============================================================================
// Included in the body of class tb_test.

  localparam int SINK_REASON = 7;
  localparam int SINK_HOP_LIMIT = 32;
  localparam int SINK_TEL_MTU = 3;
  localparam int SINK_TEL_INSERTED = 4;
  localparam int SINK_CLONE_BYTE = 44;
  localparam bit [31:0] SINK_BIT = 32'h0000_1000;
  localparam int SINK_EXPECT_NONE = 0;
  localparam int SINK_EXPECT_ERROR = 1;
  localparam int SINK_EXPECT_STRIP = 2;

  // ==========================================================================
  // Common steps
  // ==========================================================================

  task sink_setup(string kind);
    standard_setup(kind);
    sink_configure();
  endtask

  // Reports to collector 0, SINK_PORTS and the giant limit from the generator
  task sink_configure();
    configure_reports();
    reg_write(REG_SINK_PORTS, 32'(tb_meta(-1, "sink_ports", 0)));
    if (tb_meta(-1, "giant_limit", -1) >= 0) begin
      reg_write(REG_GIANT_LIMIT, 32'(tb_meta(-1, "giant_limit", 0)));
    end
  endtask

  // +SINK_ONLY=N runs frame N of the file alone, to reduce a failing case
  function bit sink_selected(int index);
    int only;
    if (!$value$plusargs("SINK_ONLY=%d", only)) return 1'b1;
    return index == only;
  endfunction

  function void sink_pcap_bytes(int index, ref byte unsigned bytes[$]);
    bytes.delete();
    for (int i = 0; i < tb_pcap_len(index); i++) begin
      bytes.push_back(8'(tb_pcap_byte(index, i)));
    end
  endfunction

  // Received length of section 3.1 from the beats as sent
  function int sink_received(tb_frame frame);
    int length = 0;
    foreach (frame.beat_keep[b]) begin
      length += (b + 1 < frame.beat_keep.size()) ? BUS_BYTES : popcount(frame.beat_keep[b]);
    end
    return length;
  endfunction

  function bit [11:0] sink_reasons(tb_frame frame);
    if (!frame.exp_report || frame.exp_rpt.size() <= SINK_CLONE_BYTE + 1) begin
      return '0;
    end
    return {frame.exp_rpt[REPORT_REASON_BYTE-1][3:0], frame.exp_rpt[REPORT_REASON_BYTE]};
  endfunction

  function int sink_clone_length(tb_frame frame);
    if (frame.exp_rpt.size() <= SINK_CLONE_BYTE + 1) begin
      return -1;
    end
    return int'({frame.exp_rpt[SINK_CLONE_BYTE][2:0], frame.exp_rpt[SINK_CLONE_BYTE+1]});
  endfunction

  // The model's expectation for a frame that the sink strips: 4L bytes fewer
  // and an export with the sink reason cloning the frame up to the block end
  function void sink_check_strip(tb_frame frame, int strip, int block_end = -1);
    if (!frame.sampled) begin
      tb_error($sformatf("%s never reached the model", frame.describe()));
      return;
    end
    if (frame.exp_bytes.size() != sink_received(frame) - strip) begin
      tb_error($sformatf("%s: model leaves %0d bytes, %0d received less a block of %0d",
                         frame.describe(), frame.exp_bytes.size(), sink_received(frame), strip));
    end
    if (!frame.exp_report || !sink_reasons(frame)[SINK_REASON]) begin
      tb_error($sformatf("%s: model sends no export (report %0d, reasons 0x%03h)",
                         frame.describe(), frame.exp_report, sink_reasons(frame)));
    end else if (block_end >= 0 && sink_clone_length(frame) != block_end) begin
      tb_error($sformatf("%s: export clones %0d bytes, the block ends at %0d", frame.describe(),
                         sink_clone_length(frame), block_end));
    end
  endfunction

  // A frame that leaves unedited and sends no export
  function void sink_check_unedited(tb_frame frame);
    if (!frame.sampled) begin
      tb_error($sformatf("%s never reached the model", frame.describe()));
      return;
    end
    if (!race_same(frame.exp_bytes, frame.bytes)) begin
      tb_error($sformatf("%s: model edits a frame that must leave as received", frame.describe()));
    end
    if (sink_reasons(frame)[SINK_REASON]) begin
      tb_error($sformatf("%s: model sends an export", frame.describe()));
    end
  endfunction

  task sink_counters(int strips, int errors);
    bit [31:0] value;
    reg_read(REG_SINK_STRIP, value);
    if (value != 32'(strips)) begin
      tb_error($sformatf("SINK_STRIP is %0d, %0d frames were stripped", value, strips));
    end
    reg_read(REG_SINK_ERR, value);
    if (value != 32'(errors)) begin
      tb_error($sformatf("SINK_ERR is %0d, %0d frames had a sink error", value, errors));
    end
  endtask

  // ==========================================================================
  // Transit hops on the model
  // ==========================================================================
  // The frame passes the model as a good frame with SINK_PORTS clear, as at
  // a transit node, and the model state is put back afterwards, so the block
  // and the model still agree. Returns the telemetry case of the hop.
  function int sink_model_hop(tb_frame frame);
    tb_frame hop = new();
    int      flags;
    int      length;
    hop.bytes = frame.bytes;
    hop.make_beats();
    mi_dpi_frame_begin(32'(frame.ig_port), 32'(frame.eg_port), 32'(frame.qid),
                       32'(frame.enq_depth), 32'(frame.deq_depth), 64'(frame.ig_ts), 0);
    foreach (hop.beat_data[b]) begin
      int unsigned data[DATA_WORDS];
      int unsigned keep[KEEP_WORDS];
      for (int w = 0; w < DATA_WORDS; w++) data[w] = hop.beat_data[b][32*w+:32];
      for (int w = 0; w < KEEP_WORDS; w++) keep[w] = hop.beat_keep[b][32*w+:32];
      mi_dpi_frame_beat(data, keep);
    end
    flags = mi_dpi_frame_end(0, env.time_next, env.intervals_sent);
    if (flags[0] || flags[1]) begin
      tb_error($sformatf("%s: transit hop discarded or flagged the frame", frame.describe()));
      return 0;
    end
    frame.bytes.delete();
    length = mi_dpi_out_len();
    for (int i = 0; i < length; i++) begin
      frame.bytes.push_back(8'(mi_dpi_out_byte(i)));
    end
    return mi_dpi_cov_tel_case();
  endfunction

  // Hops until 'hops' are done, or with 'hops' zero until the MTU stops one
  function int sink_transit(tb_frame frame, int hops);
    int done = 0;
    int limit = (hops == 0) ? SINK_HOP_LIMIT : hops;
    mi_dpi_save(1);
    void'(mi_dpi_reg_write(32'(REG_SINK_PORTS), 0, 32'hF));
    for (int h = 0; h < limit && !stop_request; h++) begin
      int tel_case = sink_model_hop(frame);
      if (tel_case == SINK_TEL_INSERTED) begin
        done++;
        continue;
      end
      if (hops != 0 || tel_case != SINK_TEL_MTU || done == 0) begin
        tb_error($sformatf("%s: transit hop %0d ends in telemetry case %0d", frame.describe(),
                           h, tel_case));
      end
      break;
    end
    mi_dpi_restore(1);
    frame.make_beats();
    return done;
  endfunction

  // The driver's telemetry source on the frame a source receives, which must
  // give the frame as the generator instrumented it
  function void sink_source(int index, byte unsigned original[$], tb_frame frame);
    int length;
    byte unsigned bytes[$];
    foreach (original[i]) mi_dpi_source_in_byte(i, int'(original[i]));
    length = mi_dpi_source_run(original.size(), shim_port, dscp_value,
                               int'(tb_meta(index, "bitmap", 0)), int'(tb_meta(index, "rhc", 0)),
                               int'(tb_meta(index, "domain", 0)));
    for (int i = 0; i < length; i++) bytes.push_back(8'(mi_dpi_source_out_byte(i)));
    if (!race_same(bytes, frame.bytes)) begin
      tb_error($sformatf("%s: the driver's source gives %0d bytes unlike the generator's frame",
                         frame.describe(), length));
      return;
    end
    frame.bytes = bytes;
    frame.make_beats();
  endfunction

  // ==========================================================================
  // Round trip from a source through transit hops to the sink
  // ==========================================================================
  // The generator gives each frame as the source receives it and as the
  // source sends it, which the driver's source gives as well for frames
  // without a tunnel. After the hops, the sink must give back the first.
  task test_sink_round_trip();
    tb_frame      sent     [$];
    byte unsigned original [$] [$];
    int           hops_total = 0;
    int           strips = 0;
    sink_setup("sink_round_trip");
    env.tm.gap_in_pct  = 10;
    env.tm.gap_out_pct = 20;
    env.mac.ready_pct  = 80;

    for (int i = 0; i + 1 < frame_count && !stop_request; i += 2) begin
      byte unsigned bytes[$];
      tb_frame      frame;
      int           done;
      if (!sink_selected(i + 1)) continue;
      frame = make_frame(i + 1);
      sink_pcap_bytes(i, bytes);
      if (tb_meta(i + 1, "tunnel", 0) == 0) sink_source(i + 1, bytes, frame);
      done = sink_transit(frame, int'(tb_meta(i + 1, "hops", 1)));
      hops_total += done;
      frame.label = $sformatf("%s/hops%0d", frame.label, done);
      original.push_back(bytes);
      sent.push_back(frame);
    end
    foreach (sent[k]) env.tm.push(sent[k]);
    wait_quiet();

    foreach (sent[k]) begin
      sink_check_strip(sent[k], sent[k].bytes.size() - original[k].size());
      if (sent[k].sampled && !race_same(sent[k].exp_bytes, original[k])) begin
        tb_error($sformatf("%s: model output is not the frame the source received",
                           sent[k].describe()));
      end
      strips++;
    end
    $display("MEASURE sink_round_trip frames=%0d hops=%0d", sent.size(), hops_total);
    sink_counters(strips, 0);
    finish();
  endtask

  // ==========================================================================
  // Block positions
  // ==========================================================================
  task test_sink_blocks();
    tb_frame sent[$];
    sink_setup("sink_blocks");
    env.tm.gap_in_pct = 10;
    env.mac.ready_pct = 70;
    for (int i = 0; i < frame_count; i++) begin
      if (sink_selected(i)) sent.push_back(make_frame(i));
    end
    foreach (sent[i]) env.tm.push(sent[i]);
    wait_quiet();
    foreach (sent[i]) begin
      int index = sent[i].source;
      sink_check_strip(sent[i], int'(tb_meta(index, "strip", 0)), int'(tb_meta(index, "end", -1)));
    end
    sink_counters(sent.size(), 0);
    finish();
  endtask

  // ==========================================================================
  // Sink errors and blocks that are not processed
  // ==========================================================================
  task test_sink_errors();
    tb_frame sent[$];
    int      strips = 0;
    int      errors = 0;
    sink_setup("sink_errors");
    env.tm.gap_in_pct = 10;
    env.mac.ready_pct = 80;
    for (int i = 0; i < frame_count; i++) begin
      if (sink_selected(i)) sent.push_back(make_frame(i));
    end
    foreach (sent[i]) env.tm.push(sent[i]);
    wait_quiet();
    foreach (sent[i]) begin
      case (int'(tb_meta(sent[i].source, "expect", 0)))
        SINK_EXPECT_STRIP: begin
          sink_check_strip(sent[i], int'(tb_meta(sent[i].source, "strip", 0)));
          strips++;
        end
        SINK_EXPECT_ERROR: begin
          sink_check_unedited(sent[i]);
          errors++;
        end
        SINK_EXPECT_NONE: sink_check_unedited(sent[i]);
        default: tb_error($sformatf("%s: no expectation given", sent[i].describe()));
      endcase
    end
    sink_counters(strips, errors);
    finish();
  endtask

  // ==========================================================================
  // Late receive errors on sink frames
  // ==========================================================================
  // The frame is stripped, its last beat carries o_m_err and its export is
  // sent (Datasheet, sections 3.2 and 9.1).
  task test_sink_late();
    tb_frame sent[$];
    int      late = 0;
    sink_setup("sink_late");
    env.tm.gap_in_pct  = 20;
    env.tm.gap_out_pct = 10;
    env.mac.ready_pct  = 70;
    for (int i = 0; i < frame_count; i++) begin
      if (sink_selected(i)) sent.push_back(make_frame(i));
    end
    foreach (sent[i]) env.tm.push(sent[i]);
    wait_quiet();
    foreach (sent[i]) begin
      int index = sent[i].source;
      bit giant = sink_received(sent[i]) > int'(tb_meta(-1, "giant_limit", 9216));
      bit bad_keep = tb_meta(index, "bad_keep_beat", -1) >= 0;
      sink_check_strip(sent[i], int'(tb_meta(index, "strip", 0)));
      if (sent[i].sampled && sent[i].exp_err != (giant || bad_keep)) begin
        tb_error($sformatf("%s: model gives err %0d for giant %0d and bad keep %0d",
                           sent[i].describe(), sent[i].exp_err, giant, bad_keep));
      end
      late += int'(giant || bad_keep);
    end
    $display("MEASURE sink_late frames=%0d late=%0d", sent.size(), late);
    sink_counters(sent.size(), 0);
    finish();
  endtask

  // ==========================================================================
  // Transit and sink frames on one port, programs and a racing table write
  // ==========================================================================
  // Stage 0 looks up the IPv4 destination in its ternary table. Entry 0
  // (10.9.0.1) sets the sink bit with a CTRL operation and entry 1
  // (10.9.0.2) clears it, and 10.9.0.3 misses and keeps the bit that
  // SINK_PORTS gave. Writes of the two results then swap the roles while
  // frames arrive in every cycle, and last SINK_PORTS is inverted.
  localparam int SINK_MIXED_PROGRAM = 1;
  localparam int SINK_MIXED_MISS = 3;
  localparam int SINK_MIXED_DST_LAST = 33;

  function void sink_mixed_result(int entry, bit set);
    int unsigned words[17];
    foreach (words[k]) words[k] = 0;
    words[0] = SINK_BIT;
    words[1] = set ? SINK_BIT : 0;
    words[4] = SINK_MIXED_PROGRAM;
    tb_prog_table_write(TABLE_RESULT, 0, entry, words, 5);
  endfunction

  function bit sink_mixed_expect(tb_frame frame, bit [7:0] sink_ports, bit entry0_set,
                                 bit entry1_set);
    case (frame.bytes[SINK_MIXED_DST_LAST])
      8'd1:    return entry0_set;
      8'd2:    return entry1_set;
      default: return sink_ports[frame.eg_port[2:0]];
    endcase
  endfunction

  function void sink_mixed_check(tb_frame frames[$], bit [7:0] sink_ports, bit entry0_set,
                                 bit entry1_set, ref int strips);
    foreach (frames[i]) begin
      bit sink = sink_mixed_expect(frames[i], sink_ports, entry0_set, entry1_set);
      if (!frames[i].sampled) begin
        tb_error($sformatf("%s never reached the model", frames[i].describe()));
      end else if (sink != (frames[i].exp_bytes.size() < frames[i].bytes.size())) begin
        tb_error($sformatf("%s: model %s the frame, the program makes it a %s frame",
                           frames[i].describe(),
                           frames[i].exp_bytes.size() < frames[i].bytes.size() ? "strips" :
                           "does not strip", sink ? "sink" : "transit"));
      end
      strips += int'(frames[i].exp_bytes.size() < frames[i].bytes.size());
    end
  endfunction

  task test_sink_mixed();
    int unsigned ops [16];
    int unsigned data[ 4];
    tb_frame     sent[$];
    bit [ 7:0]   sink_ports;
    int          strips = 0;
    int          race_strips;
    bit [31:0]   value;
    sink_setup("sink_mixed");
    sink_ports = 8'(tb_meta(-1, "sink_ports", 0));

    tb_prog_clear();
    race_keys(0);
    foreach (ops[k]) ops[k] = 0;
    ops[0] = tb_prog_op(9, 0, tb_prog_opnd(1, 0), tb_prog_opnd(1, 1), 0);
    tb_prog_program(0, SINK_MIXED_PROGRAM, ops, 0, 0);
    race_tcam_write(0, 0, 32'h0A09_0001);
    sink_mixed_result(0, 1'b1);
    race_tcam_write(0, 1, 32'h0A09_0002);
    sink_mixed_result(1, 1'b0);
    data = '{0, 0, 0, 0};
    tb_prog_stage_default(0, SINK_MIXED_MISS, data);
    send_program();

    // Fixed roles, shaped traffic
    env.tm.gap_in_pct  = 10;
    env.tm.gap_out_pct = 10;
    env.mac.ready_pct  = 80;
    for (int i = 0; i < frame_count; i++) begin
      sent.push_back(make_frame(i));
      env.tm.push(sent[i]);
    end
    wait_quiet();
    sink_mixed_check(sent, sink_ports, 1'b1, 1'b0, strips);

    // Result writes racing frames in every cycle
    race_begin();
    race_cycles(60);
    sink_mixed_result(0, 1'b0);
    race_send();
    race_cycles(40);
    sink_mixed_result(1, 1'b1);
    race_send();
    race_cycles(60);
    race_end();
    reg_read(REG_SINK_STRIP, value, 1'b0);
    race_strips = int'(value) - strips;
    $display("MEASURE sink_mixed race_frames=%0d race_strips=%0d", race_next, race_strips);
    strips = int'(value);

    // Roles swapped, SINK_PORTS inverted
    sink_ports = ~sink_ports;
    reg_write(REG_SINK_PORTS, 32'(sink_ports));
    sent.delete();
    for (int i = 0; i < frame_count; i++) begin
      sent.push_back(make_frame(i));
      env.tm.push(sent[i]);
    end
    wait_quiet();
    sink_mixed_check(sent, sink_ports, 1'b0, 1'b1, strips);
    sink_counters(strips, 0);
    check_stage_counters = 1'b1;
    finish();
  endtask

  // ==========================================================================
  // Reset in mid sink frame on each stream
  // ==========================================================================
  // Round 0 cuts an input frame, round 1 an output frame and round 2 an
  // export. A frame and a register write are presented in the first cycle
  // after each reset, and after the block is programmed again a sink frame
  // and its export must come through.
  task sink_wait_mid(int port);
    int limit = 0;
    while (limit < 20000 && !stop_request) begin
      if (port == 0 && env.tm.open != null && env.tm.sending != null &&
          env.tm.sending.beat_data.size() - env.tm.beat > 3) break;
      if (port == 1 && env.mac.in_frame && env.mac.current != null &&
          env.mac.current.bytes.size() >= 2 * BUS_BYTES) break;
      if (port == 2 && env.col.in_frame) break;
      @(tick);
      limit++;
    end
    if (limit >= 20000) begin
      tb_error($sformatf("stream %0d never in mid sink frame", port));
    end
  endtask

  task test_sink_reset();
    string       streams [3] = '{"s_axis", "m_axis", "r_axis"};
    tb_axil_req  req;
    tb_frame     frame;
    int unsigned mac_cut;
    int unsigned col_cut;
    int unsigned checked;
    int unsigned reports;
    env.gate.enable           = 1'b1;
    env.axil.start_into_reset = 1'b1;
    sink_setup("sink_reset");
    env.tm.abandon_on_reset = 1'b1;
    env.axil.delay_max      = 0;

    for (int port = 0; port < 3 && !stop_request; port++) begin
      mac_cut            = env.mac.cut_frames;
      col_cut            = env.col.cut_frames;
      env.mac.ready_pct  = (port == 1) ? 30 : 100;
      env.col.ready_pct  = (port == 2) ? 20 : 100;
      env.report_exact   = port != 2;
      env.tm.gap_in_pct  = 0;
      env.tm.gap_out_pct = 0;
      send_frames(port * 8, 8);
      sink_wait_mid(port);
      env.tm.hold = 1'b1;
      present_at_fall(3);
      wait_last_reset_cycle();
      env.axil.outstanding = 1;
      frame = make_frame(port * 8 + 8);
      frame.not_before = cycle + 1;
      env.tm.queue.delete();
      env.tm.queue.push_front(frame);
      env.tm.hold = 1'b0;
      req = env.axil.write(REG_NODE_ID, 32'h5100_0000 + 32'(port));
      wait_reset_done();
      check_first_access(req);
      wait_until_sweep_end();
      env.mac.ready_pct = 100;
      env.col.ready_pct = 100;
      wait_quiet();
      env.report_exact = 1'b1;
      if (frame.first_cycle != env.sweep_end) begin
        tb_error($sformatf("%s: frame waiting since the first cycle after reset accepted in %0d, sweep ended in %0d",
                           streams[port], frame.first_cycle, env.sweep_end));
      end
      if (port == 1 && env.mac.cut_frames == mac_cut) begin
        tb_error("m_axis: the reset cut no output frame");
      end
      if (port == 2 && env.col.cut_frames == col_cut) begin
        tb_error("r_axis: the reset cut no export");
      end

      // Programmed again, a sink frame and its export come through
      load_default_program();
      configure_from_meta();
      sink_configure();
      checked = env.frames_checked;
      reports = env.reports_checked;
      frame   = make_frame(30 + port);
      env.tm.push(frame);
      wait_quiet();
      sink_check_strip(frame, int'(tb_meta(30 + port, "strip", 0)));
      if (env.frames_checked == checked || env.reports_checked == reports) begin
        tb_error($sformatf("%s: no frame and export after the reset", streams[port]));
      end
      sink_counters(1, 0);
      $display("MEASURE sink_reset stream=%s mac_cut=%0d col_cut=%0d", streams[port],
               env.mac.cut_frames - mac_cut, env.col.cut_frames - col_cut);
    end
    finish();
  endtask
