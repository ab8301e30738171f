// ============================================================================
// tb_test_fw_gap.svh : flow-watch frames and commands at every spacing
// ============================================================================
// Included in the body of class tb_test.

  // ==========================================================================
  // Bucket steps of a flow
  // ==========================================================================
  // Seven frames take a flow's stored buckets (latency, depth) from (0, 0) to
  // (2, 0) with four reports, at a delta of 2 for both. Every step behind a
  // report has another outcome when the frame misses that report's rewrite
  // of the record: steps 1, 3 and 6 are 2 or more away from the buckets
  // stored before the rewrite, and step 5 is less than 2 away from them in
  // both. The next round mirrors the latency bucket (2 - bucket), so it
  // starts from (2, 0) and ends at (0, 0).
  localparam int GAP_MAX = 6;
  localparam int GAP_STEPS = 7;
  localparam int GAP_FLOWS = 4;
  localparam int GAP_LAT_SHIFT = 10;
  localparam int GAP_DEPTH_SHIFT = 6;
  localparam int GAP_LAT_OFFSET = 200;
  localparam int GAP_DEPTH_OFFSET = 5;
  localparam int GAP_FLOW_STREAM = 28;
  localparam int GAP_WORD_STREAM = 16;
  localparam int GAP_COMMAND_LEAD = 24;
  localparam int GAP_COMMAND_TAIL = 60;
  localparam int GAP_DEPTH_STEP = 3;
  localparam int GAP_SCRUB_LEAD = 64;
  localparam int GAP_SCRUB_TAIL = 24;
  localparam int GAP_SCRUB_WAIT = 2000;
  localparam int GAP_NO_INTENT = -1;
  localparam int GAP_REASON_LAT = 1;
  localparam int GAP_REASON_DEPTH = 2;
  localparam int GAP_REASON_NEW = 4;
  localparam int GAP_RECORD_AGE = 1000;

  // Flows of the shared word
  int          gap_source      [GAP_FLOWS];
  int unsigned gap_record      [GAP_FLOWS];
  int unsigned gap_signature   [GAP_FLOWS];
  int unsigned gap_word;

  // Place of each flow in its steps, and the buckets its record holds
  int          gap_step_of     [GAP_FLOWS];
  bit          gap_mirror      [GAP_FLOWS];
  int          gap_lat         [GAP_FLOWS];
  int          gap_depth       [GAP_FLOWS];
  bit          gap_steady      [GAP_FLOWS];

  // Frames of the current stream and the reasons each was meant to raise
  tb_frame     gap_frames      [$];
  int          gap_flows       [$];
  int          gap_intent      [$];

  // Frames behind a frame that rewrote the word, by gap in slots
  int unsigned gap_same_flow   [GAP_MAX+2];
  int unsigned gap_other_flow  [GAP_MAX+2];

  // Feeder
  bit          gap_feeding;
  int unsigned gap_tag;
  int          gap_order       [$];
  int          gap_order_pos;
  int          gap_left;
  int          gap_spacing;

  // Table reads of a race window and the data the block returned
  tb_axil_req  gap_read_cmds   [$];
  int unsigned gap_read_low    [$];
  int unsigned gap_read_high   [$];

  function void gap_step(int step, bit mirror, output int lat, output int depth,
                         output int reasons);
    case (step)
      0: begin
        lat = 0;
        depth = 2;
        reasons = GAP_REASON_DEPTH;
      end
      1: begin
        lat = 0;
        depth = 3;
        reasons = 0;
      end
      2: begin
        lat = 2;
        depth = 0;
        reasons = GAP_REASON_LAT | GAP_REASON_DEPTH;
      end
      3: begin
        lat = 2;
        depth = 1;
        reasons = 0;
      end
      4: begin
        lat = 0;
        depth = 2;
        reasons = GAP_REASON_LAT | GAP_REASON_DEPTH;
      end
      5: begin
        lat = 2;
        depth = 0;
        reasons = GAP_REASON_LAT | GAP_REASON_DEPTH;
      end
      default: begin
        lat = 1;
        depth = 0;
        reasons = 0;
      end
    endcase
    if (mirror) lat = 2 - lat;
  endfunction

  // ==========================================================================
  // Flows whose records share one word
  // ==========================================================================
  // The model's hash of the IPv4 destination and source (FW_HASH_SEL0 and 3)
  // groups the generator's flows by record word. The first word holding four
  // flows on four records is taken.
  function int unsigned gap_frame_word(int index, int first);
    return (32'(tb_pcap_byte(index, first)) << 24) | (32'(tb_pcap_byte(index, first + 1)) << 16) |
        (32'(tb_pcap_byte(index, first + 2)) << 8) | 32'(tb_pcap_byte(index, first + 3));
  endfunction

  function bit gap_find_flows();
    int unsigned hash [$];
    int unsigned words[4];
    for (int i = 0; i < frame_count; i++) begin
      words = '{gap_frame_word(i, 30), gap_frame_word(i, 26), 0, 0};
      hash.push_back(tb_prog_flow_hash(words, 2));
    end
    for (int first = 0; first < frame_count; first++) begin
      int count = 0;
      int unsigned word = (hash[first] & 32'(mi_pkg::FW_RECORDS - 1)) / ECC_FLOW_PER_WORD;
      for (int i = first; i < frame_count && count < GAP_FLOWS; i++) begin
        int unsigned record = hash[i] & 32'(mi_pkg::FW_RECORDS - 1);
        bit taken = 1'b0;
        for (int k = 0; k < count; k++) taken |= gap_record[k] == record;
        if (record / ECC_FLOW_PER_WORD != word || taken) continue;
        gap_source[count]    = i;
        gap_record[count]    = record;
        gap_signature[count] = hash[i] >> 16;
        count++;
      end
      if (count == GAP_FLOWS) begin
        gap_word = word;
        for (int k = 0; k < GAP_FLOWS; k++) begin
          tb_note($sformatf("fw_spacing: flow %0d is frame %0d, record %0d, signature 0x%04h", k,
                            gap_source[k], gap_record[k], gap_signature[k]));
        end
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // ==========================================================================
  // Frames
  // ==========================================================================
  // Flow k reports to collector k. Frames of a flow differ in their queue
  // ID alone, which the report header carries, so that the report names its
  // frame and the place of a command is found exactly. No queue has a
  // hysteresis entry enabled. The hop latency is the bucket's lower
  // edge plus GAP_LAT_OFFSET plus the time between this call and the
  // frame's egress sample, a few hundred nanoseconds, so it stays in the
  // bucket.
  function void gap_push(int flow, longint at, int lat, int depth, int reasons);
    tb_frame frame = make_frame(gap_source[flow]);
    int      offset = (lat << GAP_LAT_SHIFT) + GAP_LAT_OFFSET;
    frame.label      = $sformatf("fw_spacing/flow%0d", flow);
    frame.ig_port    = 16'(flow);
    frame.qid        = 6'(gap_tag);
    gap_tag++;
    frame.deq_depth  = 21'((depth << GAP_DEPTH_SHIFT) + GAP_DEPTH_OFFSET);
    frame.ig_ts      = 48'(env.time_next - 64'(offset));
    frame.not_before = at;
    env.tm.push(frame);
    gap_frames.push_back(frame);
    gap_flows.push_back(flow);
    gap_intent.push_back(reasons);
  endfunction

  // Next frame of a flow: its next step, or its stored buckets when steady
  function void gap_push_next(int flow, longint at);
    int lat;
    int depth;
    int reasons;
    if (gap_steady[flow]) begin
      gap_push(flow, at, gap_lat[flow], gap_depth[flow], GAP_NO_INTENT);
      return;
    end
    gap_step(gap_step_of[flow], gap_mirror[flow], lat, depth, reasons);
    if (reasons != 0) begin
      gap_lat[flow]   = lat;
      gap_depth[flow] = depth;
    end
    gap_step_of[flow]++;
    if (gap_step_of[flow] == GAP_STEPS) begin
      gap_step_of[flow] = 0;
      gap_mirror[flow]  = !gap_mirror[flow];
    end
    gap_push(flow, at, lat, depth, reasons);
  endfunction

  // Frames in turn over gap_order, gap_spacing idle slots apart, until
  // gap_left reaches zero (never when negative). Two frames wait ahead, so
  // each one-beat frame is offered in the cycle its place allows.
  task gap_feed();
    longint at = cycle + 4;
    int     step;
    while (gap_feeding && !stop_request) begin
      if (gap_left != 0 && env.tm.queue.size() < 2) begin
        if (at < cycle + 2) at = cycle + 2;
        gap_push_next(gap_order[gap_order_pos % gap_order.size()], at);
        gap_order_pos++;
        if (gap_left > 0) gap_left--;
        step = gap_spacing + 1;
        at += longint'(step);
      end else begin
        @(tick);
      end
    end
  endtask

  function void gap_order_all(int flows);
    gap_order.delete();
    for (int flow = 0; flow < flows; flow++) gap_order.push_back(flow);
  endfunction

  task gap_feed_start(int spacing, int count);
    gap_spacing   = spacing;
    gap_left      = count;
    gap_order_pos = 0;
    gap_feeding   = 1'b1;
    fork
      gap_feed();
    join_none
  endtask

  task gap_feed_stop();
    gap_left = 0;
    while (!env.tm.idle() && !stop_request) @(tick);
    gap_feeding = 1'b0;
    @(tick);
  endtask

  // ==========================================================================
  // Checks of a stream
  // ==========================================================================
  // Each frame with steps must have raised what its step intends, or the
  // stream did not test what it sets out to. The gap behind every frame
  // that rewrote the word is counted, from the slot cycles of the two
  // one-beat frames.
  function void gap_check_stream(bit held);
    for (int i = 0; i < gap_frames.size(); i++) begin
      tb_frame frame = gap_frames[i];
      int      gap;
      if (gap_intent[i] != GAP_NO_INTENT) begin
        if (frame.exp_report != (gap_intent[i] != 0) ||
            (!held && frame.exp_reasons != 32'(gap_intent[i]))) begin
          tb_error($sformatf("%s: model reports %0d with reasons 0x%02h, the step intends 0x%02h",
                             frame.describe(), frame.exp_report, frame.exp_reasons,
                             gap_intent[i]));
        end
      end
      if (i == 0 || gap_intent[i-1] <= 0) continue;
      gap = int'(frame.decide_cycle - gap_frames[i-1].decide_cycle) - 1;
      if (gap < 0 || gap > GAP_MAX) gap = GAP_MAX + 1;
      if (gap_flows[i] == gap_flows[i-1]) gap_same_flow[gap]++;
      else gap_other_flow[gap]++;
    end
    gap_frames.delete();
    gap_flows.delete();
    gap_intent.delete();
  endfunction

  task gap_stream(int spacing, int count);
    gap_feed_start(spacing, count);
    while (gap_left != 0 && !stop_request) @(tick);
    gap_feed_stop();
    wait_quiet();
    gap_check_stream(1'b0);
  endtask

  // ==========================================================================
  // Flow-record commands
  // ==========================================================================
  // The report time is set a little before now, so that the scrub walk
  // later finds the record young and leaves it alone.
  function void gap_record_write(int flow, int lat, int depth);
    int unsigned     words[17];
    longint unsigned value;
    longint unsigned time_ns = env.time_next - 64'(GAP_RECORD_AGE);
    value = (64'd1 << 63) | (64'(gap_signature[flow]) << 46) | (64'(lat) << 38) |
        (64'(depth) << 30) | (time_ns & 64'h3FFF_FFFF);
    foreach (words[k]) words[k] = 0;
    words[0] = value[31:0];
    words[1] = value[63:32];
    tb_prog_table_write(TABLE_FLOW, 0, int'(gap_record[flow]), words, FLOW_WORDS);
  endfunction

  // A read among the frames, with the data the block returned kept for
  // race_read_fits
  task gap_record_read(int flow);
    tb_axil_req command;
    tb_axil_req low;
    tb_axil_req high;
    tb_prog_clear();
    tb_prog_table_read(TABLE_FLOW, 0, int'(gap_record[flow]));
    race_send();
    if (env.axil.deferred.size() == 0) begin
      tb_error("fw_spacing: the table read was not accepted");
      return;
    end
    command = env.axil.deferred[$];
    low     = env.axil.read(REG_TBL_RDATA, 1'b0);
    race_wait(low);
    high = env.axil.read(REG_TBL_RDATA + 16'd4, 1'b0);
    race_wait(high);
    gap_read_cmds.push_back(command);
    gap_read_low.push_back(low.rdata);
    gap_read_high.push_back(high.rdata);
  endtask

  // A flow-record read fits a place only where the model reads the same
  function bit race_read_fits(tb_axil_req command);
    foreach (gap_read_cmds[i]) begin
      if (gap_read_cmds[i] == command) begin
        int unsigned low;
        int unsigned high;
        void'(mi_dpi_reg_read(32'(REG_TBL_RDATA), low));
        void'(mi_dpi_reg_read(32'(REG_TBL_RDATA) + 32'd4, high));
        return low == gap_read_low[i] && high == gap_read_high[i];
      end
    end
    return 1'b1;
  endfunction

  // Flow 0 runs its steps and flow 1 repeats its stored buckets, in turn at
  // one spacing. Four commands follow each other as closely as the register
  // interface allows: a write of flow 1's record with the depth bucket
  // GAP_DEPTH_STEP higher, so that exactly one later frame of flow 1
  // reports, a read of flow 0's record, a write of flow 3's record, which
  // has no frames here, and a read of flow 1's record. The places of the
  // commands among the frames are found from the outputs and read data.
  // The first command is delayed by phase cycles, so that the windows of
  // one gap put the commands at different places within it.
  task gap_command_window(int spacing, int phase);
    int          target = 3;
    int unsigned reports = 0;
    wait_quiet();
    race_frames.delete();
    env.hold_frames         = 1'b1;
    env.axil.defer_commands = 1'b1;
    race_feeding            = 1'b0;
    gap_steady[1]           = 1'b1;
    gap_order_all(2);
    gap_feed_start(spacing, -1);
    race_cycles(GAP_COMMAND_LEAD + phase);

    tb_prog_clear();
    gap_record_write(1, gap_lat[1], gap_depth[1] + GAP_DEPTH_STEP);
    race_send();
    gap_record_read(0);
    tb_prog_clear();
    gap_record_write(target, gap_lat[target], gap_depth[target] + GAP_DEPTH_STEP);
    race_send();
    gap_record_read(1);
    race_cycles(GAP_COMMAND_TAIL);
    gap_feed_stop();
    race_end();

    foreach (gap_frames[i]) begin
      if (gap_flows[i] == 1 && gap_frames[i].exp_report) reports++;
    end
    if (reports != 1) begin
      tb_error($sformatf("fw_spacing: %0d frames of flow 1 reported after the write of its record",
                         reports));
    end
    gap_check_stream(1'b1);
    gap_read_cmds.delete();
    gap_read_low.delete();
    gap_read_high.delete();
    gap_steady[1] = 1'b0;

    // Every record of the word as the frames and commands left it, then
    // flow 3's record back to the buckets its steps expect
    for (int flow = 0; flow < GAP_FLOWS; flow++) begin
      read_table(TABLE_FLOW, 0, int'(gap_record[flow]), FLOW_WORDS);
    end
    tb_prog_clear();
    gap_record_write(target, gap_lat[target], gap_depth[target]);
    send_program();
  endtask

  // ==========================================================================
  // Scrubs of the word
  // ==========================================================================
  // The walk runs at the shortest interval. A single-bit error in the last
  // stateful register marks the slot ahead of the flow records, and one in
  // the first record of the next word, where no frame goes, marks the slot
  // behind the shared word. Frames of the four flows run in turn at one
  // spacing from before the first mark to after the second, so the scrub
  // of the word falls among them. The walk's next pass is expected one walk
  // after the first mark, and the frames start phase cycles later in each
  // pass of one gap, so that the scrub meets them at different places.
  task gap_log_count(int ram, output bit [31:0] value);
    reg_read(REG_ECC_LOG + 16'(16 * ram), value, 1'b0);
  endtask

  task gap_scrub_pass(int spacing, int phase, int sentinel, inout longint marker_at);
    int        walk_slots = WALK_SLOTS_TO_FLOW + mi_pkg::FW_RECORDS / ECC_FLOW_PER_WORD;
    longint    walk_cycles = longint'(walk_slots) * longint'(WALK_SPACING);
    bit [31:0] marker_before;
    bit [31:0] sentinel_before;
    bit [31:0] value;
    int        lead;
    bit [31:0] sentinel_now;
    longint    accepted;
    longint    started;
    longint    passed = -1;
    longint    limit;
    ecc_inject(walk_marker_ram(), mi_pkg::SAL_WORDS - 1, 1);
    ecc_inject(ECC_RAM_FLOW, sentinel, 1);
    gap_log_count(walk_marker_ram(), marker_before);
    gap_log_count(ECC_RAM_FLOW, sentinel_before);
    lead = GAP_SCRUB_LEAD - phase;
    ecc_idle_until(marker_at + walk_cycles - longint'(lead));

    gap_order_all(GAP_FLOWS);
    accepted = env.tm.beats_accepted;
    gap_feed_start(spacing, -1);
    while (env.tm.beats_accepted == accepted && !stop_request) @(tick);
    started = cycle;
    gap_log_count(walk_marker_ram(), value);
    gap_log_count(ECC_RAM_FLOW, sentinel_now);
    if (value != marker_before || sentinel_now != sentinel_before) begin
      tb_error($sformatf({"fw_spacing: the walk reached the flow records before the frames",
                          " at gap %0d"}, spacing));
    end
    marker_at = -1;
    limit     = cycle + longint'(GAP_SCRUB_WAIT);
    while (passed < 0 && cycle < limit && !stop_request) begin
      if (marker_at < 0) begin
        gap_log_count(walk_marker_ram(), value);
        if (value != marker_before) marker_at = cycle;
      end else begin
        gap_log_count(ECC_RAM_FLOW, value);
        if (value != sentinel_before) passed = cycle;
        if (value != sentinel_before && value != sentinel_before + 1) begin
          tb_error($sformatf("fw_spacing: %0d scrubs logged the error of word %0d in one pass",
                             value - sentinel_before, gap_word + 1));
        end
      end
    end
    wait_cycles(GAP_SCRUB_TAIL);
    gap_feed_stop();
    wait_quiet();
    gap_check_stream(1'b0);
    $display("MEASURE fw_spacing scrub gap=%0d phase=%0d frames_from=%0d marker=%0d passed=%0d",
             spacing, phase, started, marker_at, passed);
    if (passed < 0) begin
      tb_error($sformatf("fw_spacing: the walk did not pass word %0d under frames at gap %0d",
                         gap_word, spacing));
      marker_at = cycle;
    end

    // Both marks were scrubbed once, in walk order
    walk_marker_logged();
    mi_dpi_ecc_scrub(ECC_RAM_FLOW, sentinel, sentinel / ECC_FLOW_PER_WORD);
    ecc_check_logs($sformatf("after the scrub pass at gap %0d, phase %0d", spacing, phase));
  endtask

  task gap_scrub_passes();
    longint reached;
    longint marker_at;
    int     walk_tail = (mi_pkg::FW_RECORDS / ECC_FLOW_PER_WORD + 8) * WALK_SPACING;
    int     sentinel = int'((gap_word + 1) * ECC_FLOW_PER_WORD);
    if (gap_word + 1 >= mi_pkg::FW_RECORDS / ECC_FLOW_PER_WORD) begin
      tb_error("fw_spacing: the shared word is the last one, so no word follows it");
      return;
    end

    // First pass without frames, to find where the walk is. The marks of
    // the next pass are placed once the walk has left the flow records.
    walk_start();
    walk_to_flow_records(reached);
    marker_at = cycle;
    walk_marker_logged();
    ecc_idle_until(marker_at + longint'(walk_tail));
    for (int spacing = 0; spacing <= GAP_MAX && !stop_request; spacing++) begin
      for (int phase = 0; phase <= spacing && !stop_request; phase++) begin
        gap_scrub_pass(spacing, phase, sentinel, marker_at);
      end
    end
    reg_write(REG_CTRL, 32'h3);
    ecc_require_events();
  endtask

  // ==========================================================================
  // Test
  // ==========================================================================
  task test_fw_spacing();
    standard_setup("fw_spacing");
    load_watch_program();
    configure_watch(32'hFFFF_FFFF, 255);
    reg_write(REG_IRQ_ENABLE, 32'h3);
    env.axil.delay_max = 0;
    env.axil.ready_pct = 100;
    foreach (gap_same_flow[g]) begin
      gap_same_flow[g]  = 0;
      gap_other_flow[g] = 0;
    end
    if (!gap_find_flows()) begin
      tb_error("fw_spacing: no record word holds four of the generated flows");
      finish();
      return;
    end

    // Each flow new, at buckets (0, 0)
    for (int flow = 0; flow < GAP_FLOWS; flow++) begin
      gap_step_of[flow] = 0;
      gap_mirror[flow]  = 1'b0;
      gap_lat[flow]     = 0;
      gap_depth[flow]   = 0;
      gap_steady[flow]  = 1'b0;
      gap_push(flow, cycle + 2, 0, 0, GAP_REASON_NEW);
      wait_quiet();
    end
    gap_check_stream(1'b0);

    // One flow at every gap
    gap_order_all(1);
    for (int spacing = 0; spacing <= GAP_MAX && !stop_request; spacing++) begin
      gap_stream(spacing, GAP_FLOW_STREAM);
    end

    // Two to four flows of the word in turn at every gap
    for (int flows = 2; flows <= GAP_FLOWS && !stop_request; flows++) begin
      gap_order_all(flows);
      for (int spacing = 0; spacing <= GAP_MAX && !stop_request; spacing++) begin
        gap_stream(spacing, GAP_WORD_STREAM);
      end
    end

    // Table commands among the frames at every gap
    for (int spacing = 0; spacing <= GAP_MAX && !stop_request; spacing++) begin
      for (int phase = 0; phase <= spacing && !stop_request; phase++) begin
        gap_command_window(spacing, phase);
      end
    end

    // Scrubs of the word among the frames at every gap
    gap_scrub_passes();

    for (int g = 0; g <= GAP_MAX + 1; g++) begin
      $display("MEASURE fw_spacing gap=%0d%s behind_same_flow=%0d behind_other_flow=%0d", g,
               g > GAP_MAX ? "+" : "", gap_same_flow[g], gap_other_flow[g]);
      if (g <= GAP_MAX && (gap_same_flow[g] == 0 || gap_other_flow[g] == 0)) begin
        tb_error($sformatf({"fw_spacing: no frame at gap %0d behind a rewrite of its own",
                            " record or of another record of the word"}, g));
      end
    end
    for (int flow = 0; flow < GAP_FLOWS; flow++) begin
      read_table(TABLE_FLOW, 0, int'(gap_record[flow]), FLOW_WORDS);
    end
    finish();
  endtask
