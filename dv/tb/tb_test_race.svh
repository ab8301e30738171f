// ============================================================================
// tb_test_race.svh : table writes racing frames, checksum form
// ============================================================================

  // ==========================================================================
  // Race machinery
  // ==========================================================================

  localparam int RACE_MARGIN = 4;
  localparam int RACE_REPORT_SLACK = 8;
  localparam int RACE_DRAIN = 400;
  localparam int RACE_STAGES = 6;
  localparam int TABLE_EM = 0;
  localparam int TABLE_TCAM = 1;
  localparam int TABLE_RESULT = 2;
  localparam int TABLE_PROGRAM = 3;
  localparam int TABLE_SAL = 4;
  localparam int TABLE_FLOW = 5;
  localparam int CONT_PAYLOAD0 = 18;
  localparam int CONT_PAYLOAD1 = 19;
  localparam int CONT_PAYLOAD2 = 20;
  localparam int SOURCE_DST = 10;

  // A bit flip placed among the frames like a command: TBL_WDATA words 0 to
  // 5 carry the RAM, entry, flip count, syndrome and changed data bits, and
  // word 6 the log count the place must give, all ones for any
  localparam bit [15:0] RACE_INJECT = 16'hFFFC;
  localparam int unsigned RACE_ANY_COUNT = 32'hFFFF_FFFF;

  tb_frame race_frames   [$];
  bit      race_feeding;
  int      race_next;
  int      race_base;
  int      race_sent;
  int      race_commands;

  // Waiting keeps the traffic manager one frame per cycle while feeding
  task race_tick();
    if (race_feeding) begin
      while (env.tm.queue.size() < 4) begin
        env.tm.push(make_frame(race_next % frame_count));
        race_next++;
      end
    end
    @(tick);
  endtask

  task race_wait(tb_axil_req req);
    while (!req.done && !stop_request) begin
      race_tick();
    end
  endtask

  task race_cycles(int cycles);
    repeat (cycles) race_tick();
  endtask

  // Polls until the bit clears and records that read as the command's end
  task race_poll(tb_axil_req command, bit [15:0] addr, int bit_index, string what);
    for (int i = 0; i < poll_limit && !stop_request; i++) begin
      tb_axil_req status = env.axil.read(addr, 1'b0);
      race_wait(status);
      if (!status.rdata[bit_index]) begin
        command.finish_cycle = status.done_cycle;
        return;
      end
    end
    tb_error($sformatf("%s did not clear", what));
  endtask

  // Recorded writes under traffic, each command completed before the next
  task race_send();
    int         count = tb_prog_count();
    tb_axil_req req;
    for (int i = 0; i < count; i++) begin
      bit [15:0] addr = 16'(tb_prog_addr(i));
      req = env.axil.write(addr, tb_prog_data(i));
      if (addr == REG_TBL_CMD) begin
        race_wait(req);
        race_poll(req, REG_TBL_STATUS, TBL_STATUS_BUSY, "TBL_STATUS.busy");
        race_commands++;
      end else if (addr == REG_BANK_SWITCH) begin
        race_wait(req);
        race_poll(req, REG_STATUS, STATUS_SWITCH_PENDING, "STATUS.switch_pending");
        race_commands++;
      end
    end
    if (req != null) begin
      race_wait(req);
    end
    tb_prog_clear();
  endtask

  task race_begin();
    wait_quiet();
    race_frames.delete();
    env.hold_frames         = 1'b1;
    env.axil.defer_commands = 1'b1;
    race_feeding            = 1'b1;
    race_next               = 0;
    env.tm.gap_in_pct       = 0;
    env.tm.gap_out_pct      = 0;
    env.mac.ready_pct       = 100;
  endtask

  // Stops the frames, lets every output and report leave, then places the
  // held table writes among the frames
  task race_end();
    int calm = 0;
    race_feeding = 1'b0;
    while (calm < RACE_DRAIN && !stop_request) begin
      @(tick);
      calm = (env.tm.idle() && env.tm.open == null && env.to_sample.size() == 0 &&
              env.to_model.size() == 0 && !env.mac.in_frame && !env.col.in_frame &&
              env.axil.idle()) ? calm + 1 : 0;
    end
    race_resolve();
    wait_quiet();
  endtask

  // --------------------------------------------------------------------------
  // Placing a table write among the frames
  // --------------------------------------------------------------------------
  // The ports do not show where a maintenance slot fell among the frames, so
  // the place is found from the outputs. Every frame whose slot was issued
  // before the command was presented on the bus is ahead of the maintenance
  // slot, and every frame whose slot was issued after TBL_STATUS (or
  // STATUS.switch_pending) was read clear is behind it. RACE_MARGIN cycles
  // on both sides allow for the fixed delays between the ports and the
  // header path. For the frames in between, every place is tried in order:
  // the frames ahead of the place run on the model with the old entry, the
  // write is applied, and the rest run with the new one, up to the first
  // frame that may meet the next command. The first place at which the model
  // gives every output and report byte is taken, and for a read whose data
  // a test kept (race_read_fits), the same read data. A cuckoo move leaves
  // two identical copies, so every place gives the same outputs. For a write
  // that changes an outcome, this accepts exactly one run of frames that saw
  // the old entry followed by one run that saw the new one, switching inside
  // the window. When no place fits, the place with the longest matching run
  // is taken and its mismatches are reported.
  function int race_first_from(int from, longint limit, bit after);
    int index = from;
    while (index < race_frames.size() &&
           (after ? race_frames[index].decide_cycle <= limit :
                    race_frames[index].decide_cycle < limit)) begin
      index++;
    end
    return index;
  endfunction

  function void race_model(tb_frame frame);
    int flags;
    int length;
    while (race_sent < int'(frame.util_epoch)) begin
      int unsigned counts[LOCAL_PORTS];
      counts = env.interval_counts[race_sent-race_base];
      mi_dpi_util_interval(counts[0], counts[1], counts[2], counts[3], counts[4], counts[5],
                           counts[6], counts[7]);
      race_sent++;
    end
    mi_dpi_frame_begin(32'(frame.ig_port), 32'(frame.eg_port), 32'(frame.qid), 32'(frame.enq_depth),
                       32'(frame.deq_depth), 64'(frame.ig_ts), int'(frame.sb_err));
    foreach (frame.acc_data[b]) begin
      int unsigned data[DATA_WORDS];
      int unsigned keep[KEEP_WORDS];
      for (int w = 0; w < DATA_WORDS; w++) data[w] = frame.acc_data[b][32*w+:32];
      for (int w = 0; w < KEEP_WORDS; w++) keep[w] = frame.acc_keep[b][32*w+:32];
      mi_dpi_frame_beat(data, keep);
    end
    flags = mi_dpi_frame_end(int'(frame.aborted), frame.egress_time, frame.util_epoch);
    frame.exp_discarded = flags[0];
    frame.exp_err = flags[1];
    frame.exp_report = flags[2];
    frame.exp_words = mi_dpi_out_words();
    frame.exp_bytes.delete();
    frame.exp_rpt.delete();
    if (!frame.exp_discarded) begin
      length = mi_dpi_out_len();
      for (int i = 0; i < length; i++) frame.exp_bytes.push_back(8'(mi_dpi_out_byte(i)));
    end
    if (frame.exp_report) begin
      length              = mi_dpi_rpt_len();
      frame.exp_collector = mi_dpi_rpt_collector();
      for (int i = 0; i < length; i++) frame.exp_rpt.push_back(8'(mi_dpi_rpt_byte(i)));
    end
  endfunction

  function bit race_same(byte unsigned got[$], byte unsigned want[$]);
    if (got.size() != want.size()) return 1'b0;
    foreach (got[i]) begin
      if (got[i] != want[i]) return 1'b0;
    end
    return 1'b1;
  endfunction

  function void race_apply(tb_axil_req command);
    if (command.addr == RACE_INJECT) begin
      mi_dpi_ecc_inject(int'(command.tbl_wdata[0]), command.tbl_wdata[1],
                        int'(command.tbl_wdata[2]), command.tbl_wdata[3], command.tbl_wdata[4],
                        command.tbl_wdata[5]);
      return;
    end
    if (command.addr == REG_BANK_SWITCH) begin
      void'(mi_dpi_reg_write(32'(REG_BANK_SWITCH), command.data, 32'hF));
      return;
    end
    void'(mi_dpi_reg_write(32'(REG_TBL_INDEX), command.tbl_index, 32'hF));
    for (int w = 0; w < 17; w++) begin
      void'(mi_dpi_reg_write(32'(REG_TBL_WDATA) + 32'(4 * w), command.tbl_wdata[w], 32'hF));
    end
    void'(mi_dpi_reg_write(32'(REG_TBL_CMD), command.data, 32'hF));
  endfunction

  // Frames from..to-1 with the command applied ahead of frame place, against
  // the outputs not yet compared; returns the frames matched before the first
  // mismatch
  function int race_trial(int from, int place, int to, tb_axil_req command);
    int     out_pos = 0;
    int     rpt_pos = 0;
    longint boundary = -1;
    for (int i = from; i < to; i++) begin
      tb_frame frame = race_frames[i];
      if (i == place) race_apply(command);
      if (i == to - RACE_REPORT_SLACK && out_pos < env.mac.done.size()) begin
        boundary = env.mac.done[out_pos].first_cycle;
      end
      race_model(frame);
      if (!frame.exp_discarded) begin
        if (out_pos >= env.mac.done.size()) return i - from;
        if (!race_same(
                env.mac.done[out_pos].bytes, frame.exp_bytes
            ) || env.mac.done[out_pos].err != frame.exp_err) begin
          return i - from;
        end
        out_pos++;
      end
      if (frame.exp_report) begin
        if (rpt_pos >= env.col.done.size()) return i - from;
        if (!race_same(
                env.col.done[rpt_pos].bytes, frame.exp_rpt
            ) || env.col.done[rpt_pos].collector != 2'(frame.exp_collector)) begin
          return i - from;
        end
        rpt_pos++;
      end
    end

    // A report that no frame of the trial claimed belongs to a later frame,
    // so it cannot have left before the frames near the end of the trial.
    // Without this, a place that gives too few reports would fit and leave
    // its reports to the next command.
    if (rpt_pos < env.col.done.size() && (to == race_frames.size() ||
                                          env.col.done[rpt_pos].first_cycle < boundary)) begin
      return to - from - 1;
    end
    if (place == to) race_apply(command);
    return to - from;
  endfunction

  // A flip whose log count was read from the block fits only the places
  // that give that count
  function bit race_count_fits(tb_axil_req command);
    int unsigned count;
    int unsigned offset;
    if (command.addr != RACE_INJECT || command.tbl_wdata[6] == RACE_ANY_COUNT) return 1'b1;
    offset = command.tbl_wdata[2] == 1 ? 0 : 4;
    void'(mi_dpi_reg_read(32'(REG_ECC_LOG) + 16 * command.tbl_wdata[0] + offset, count));
    return count == command.tbl_wdata[6];
  endfunction

  // Frames from..to-1 on the model, compared by the scoreboard
  function void race_commit(int from, int to);
    for (int i = from; i < to; i++) begin
      tb_frame frame = race_frames[i];
      race_model(frame);
      env.frames_modeled++;
      if (!frame.exp_discarded) env.expect_out.push_back(frame);
      if (frame.exp_report) env.expect_rpt.push_back(frame);
      env.compare_frames();
      env.compare_reports();
    end
  endfunction

  function void race_resolve();
    tb_axil_req commands     [$];
    int         position = 0;
    race_frames = env.held;
    env.held.delete();
    commands = env.axil.deferred;
    env.axil.deferred.delete();
    env.axil.defer_commands = 1'b0;
    race_base = int'(env.intervals_sent);
    race_sent = race_base;

    foreach (commands[j]) begin
      tb_axil_req command = commands[j];
      int         low;
      int         high;
      int         limit;
      int         place = -1;
      int         best = -1;
      int         best_place = 0;
      int         saved_sent;
      low  = race_first_from(position, command.issue_cycle - longint'(RACE_MARGIN), 1'b0);
      high = race_first_from(low, command.finish_cycle + longint'(RACE_MARGIN), 1'b1);
      if (j + 1 < commands.size()) begin
        limit = race_first_from(high, commands[j+1].issue_cycle - longint'(RACE_MARGIN), 1'b0);
      end else begin
        limit = race_frames.size();
      end
      if (command.finish_cycle == 0) begin
        tb_error($sformatf("command 0x%08h at 0x%04h never completed", command.data, command.addr));
      end

      // Frames ahead of the window see the old entry
      race_commit(position, low);
      mi_dpi_save(0);
      saved_sent = race_sent;
      for (int candidate = low; candidate <= high; candidate++) begin
        int matched;
        mi_dpi_restore(0);
        race_sent = saved_sent;
        matched   = race_trial(low, candidate, limit, command);
        if (matched == limit - low && race_count_fits(command) && race_read_fits(command)) begin
          place = candidate;
          break;
        end
        if (matched > best) begin
          best       = matched;
          best_place = candidate;
        end
      end
      mi_dpi_restore(0);
      race_sent = saved_sent;
      if (place < 0) begin
        tb_error($sformatf(
                 "race: no place for write 0x%08h at 0x%04h (index 0x%0h) among frames %0d to %0d fits the outputs, trying %0d",
                 command.data,
                 command.addr,
                 command.tbl_index,
                 low,
                 high,
                 best_place
                 ));
        place = best_place;
      end
      tb_note($sformatf(
              "race: write 0x%08h at 0x%04h index 0x%0h, window cycles %0d to %0d, frames %0d to %0d, placed ahead of frame %0d",
              command.data,
              command.addr,
              command.tbl_index,
              command.issue_cycle,
              command.finish_cycle,
              low,
              high,
              place
              ));
      race_commit(low, place);
      race_apply(command);
      race_commit(place, limit);
      position = limit;
    end
    race_commit(position, race_frames.size());

    while (race_sent > int'(env.intervals_sent)) begin
      env.interval_counts.delete(0);
      env.intervals_sent++;
    end
    env.hold_frames = 1'b0;
    env.compare_frames();
    env.compare_reports();
    $display("MEASURE race frames=%0d commands=%0d", race_frames.size(), commands.size());
    race_frames.delete();
  endfunction

  // --------------------------------------------------------------------------
  // Programs
  // --------------------------------------------------------------------------
  function void race_keys(int stage);
    int unsigned em_sel  [4];
    int unsigned em_mask [4];
    int unsigned tcm_sel [4];
    int unsigned tcm_mask[4];
    em_sel   = '{SOURCE_DST, 127, 127, 127};
    em_mask  = '{0, 0, 0, 32'hFFFF_FFFF};
    tcm_sel  = '{SOURCE_DST, 127, 127, 127};
    tcm_mask = '{0, 0, 0, 32'hFFFF_FFFF};
    tb_prog_stage_enable(stage, 1);
    tb_prog_stage_keys(stage, em_sel, em_mask, tcm_sel, tcm_mask);
  endfunction

  // One operation adding action data word 0 to a container
  function void race_add_program(int stage, int number, int container, int sal_enable = 0);
    int unsigned ops[16];
    foreach (ops[k]) ops[k] = 0;
    ops[0] = tb_prog_op(3, container, tb_prog_opnd(0, container), tb_prog_opnd(1, 0), 0);
    tb_prog_program(stage, number, ops, sal_enable, 0);
  endfunction

  function void race_default(int stage, int action, int unsigned value);
    int unsigned data[4];
    data = '{value, 0, 0, 0};
    tb_prog_stage_default(stage, action, data);
  endfunction

  function int unsigned race_key_word();
    return 32'h0A09_0001;
  endfunction

  function int race_em_index(int bank, int way);
    int unsigned key[4];
    key = '{0, 0, 0, race_key_word()};
    return (bank << 16) | (tb_prog_em_row(bank, key) << 7) | way;
  endfunction

  function void race_em_write(int stage, int index, bit valid);
    int unsigned words[17];
    foreach (words[k]) words[k] = 0;
    if (valid) begin
      words[3] = race_key_word();
      words[4] = 32'h0100_0000 * (stage + 1) + 32'h11;
      words[5] = 32'h5A5A_0000 + stage;
      words[8] = 32'h8000_0001;
    end
    tb_prog_table_write(TABLE_EM, stage, index, words, 9);
  endfunction

  function void race_tcam_write(int stage, int entry, int unsigned value);
    int unsigned words[17];
    foreach (words[k]) words[k] = 0;
    words[3] = value;
    words[7] = 32'hFFFF_FFFF;
    words[8] = 32'h8000_0000;
    tb_prog_table_write(TABLE_TCAM, stage, entry, words, 9);
  endfunction

  function void race_result_write(int stage, int entry, int action, int unsigned value);
    int unsigned words[17];
    foreach (words[k]) words[k] = 0;
    words[0] = value;
    words[4] = action;
    tb_prog_table_write(TABLE_RESULT, stage, entry, words, 5);
  endfunction

  function void race_word_write(int table_code, int stage, int index, int unsigned low,
                                int unsigned high);
    int unsigned words[17];
    foreach (words[k]) words[k] = 0;
    words[0] = low;
    words[1] = high;
    tb_prog_table_write(table_code, stage, index, words, 2);
  endfunction

  task race_setup();
    standard_setup("race");
    reg_write(REG_COUNTER_CLEAR, 32'h1);
  endtask

  task race_finish();
    check_stage_counters = 1'b1;
    finish();
  endtask

  // ==========================================================================
  // Cuckoo moves racing lookups of their key
  // ==========================================================================
  // Every stage holds the frames' key and adds its action data to a payload
  // word on a hit, and a miss adds the default data to the next word. The key
  // moves from bank 0 to bank 1 and back in every stage in turn, new place
  // first, while frames carrying it arrive in every cycle.
  task test_race_cuckoo();
    bit [31:0] value;
    race_setup();
    tb_prog_clear();
    for (int stage = 0; stage < RACE_STAGES; stage++) begin
      race_keys(stage);
      race_add_program(stage, 1, CONT_PAYLOAD0);
      race_add_program(stage, 2, CONT_PAYLOAD1);
      race_default(stage, 2, 32'h0001_0000 << stage);
      race_em_write(stage, race_em_index(0, stage % 5), 1'b1);
    end
    send_program();

    race_begin();
    race_cycles(50);
    for (int stage = 0; stage < RACE_STAGES; stage++) begin
      int way = stage % 5;
      int other = (stage + 2) % 5;
      race_em_write(stage, race_em_index(1, other), 1'b1);
      race_em_write(stage, race_em_index(0, way), 1'b0);
      race_em_write(stage, race_em_index(0, way), 1'b1);
      race_em_write(stage, race_em_index(1, other), 1'b0);
      race_send();
    end
    race_cycles(50);
    race_end();

    // Every lookup hit in every stage
    for (int stage = 0; stage < RACE_STAGES; stage++) begin
      reg_read(REG_STAGE_COUNTERS + 16'(16 * stage) + 16'd4, value);
      if (value != 0) begin
        tb_error($sformatf("stage %0d: %0d exact-match misses during the moves", stage, value));
      end
    end
    race_finish();
  endtask

  // ==========================================================================
  // Ternary entries, results, action programs and stateful ALU words
  // ==========================================================================
  // Stage 0 has no exact-match entry, so its ternary entries decide: entry 0
  // and entry 1 both match, with different data. Stage 1 hits an exact-match
  // entry whose program is rewritten. Stage 2 counts the frames in a stateful
  // ALU register shown in a payload word.
  task test_race_tables();
    int unsigned ops[16];
    race_setup();
    tb_prog_clear();
    race_keys(0);
    race_add_program(0, 2, CONT_PAYLOAD0);
    race_tcam_write(0, 0, race_key_word());
    race_result_write(0, 0, 2, 32'h0000_0011);
    race_tcam_write(0, 1, race_key_word());
    race_result_write(0, 1, 2, 32'h0000_2200);
    race_default(0, 3, 0);

    race_keys(1);
    race_add_program(1, 1, CONT_PAYLOAD1);
    race_em_write(1, race_em_index(0, 1), 1'b1);

    race_keys(2);
    foreach (ops[k]) ops[k] = 0;
    tb_prog_program(2, 1, ops, 1, 0);
    race_em_write(2, race_em_index(1, 3), 1'b1);
    tb_prog_sal_ctrl(2, SOURCE_DST, CONT_PAYLOAD2, 1, 0, 0);
    tb_prog_sal_instr(2, 0, tb_prog_sal_word(0, 0, tb_prog_opnd(2, 1), 2, 0, 0, 0, 0, 1));
    send_program();

    race_begin();
    race_cycles(50);
    race_tcam_write(0, 0, race_key_word() ^ 32'h100);
    race_send();
    race_cycles(30);
    race_tcam_write(0, 0, race_key_word());
    race_send();
    race_result_write(0, 0, 2, 32'h0033_0000);
    race_send();
    race_result_write(0, 1, 3, 0);
    race_send();
    foreach (ops[k]) ops[k] = 0;
    ops[0] = tb_prog_op(4, CONT_PAYLOAD1, tb_prog_opnd(0, CONT_PAYLOAD1), tb_prog_opnd(1, 1), 0);
    ops[1] = tb_prog_op(1, CONT_PAYLOAD0, 0, tb_prog_opnd(1, 0), 0);
    tb_prog_program(1, 1, ops, 0, 0);
    race_send();
    race_add_program(1, 1, CONT_PAYLOAD1);
    race_send();
    race_word_write(TABLE_SAL, 2, 1, 32'h1000_0000, 32'h0000_00AB);
    race_send();
    race_cycles(20);
    race_word_write(TABLE_SAL, 2, 1, 32'hFFFF_FFF0, 32'h0000_00CD);
    race_send();
    race_cycles(50);
    race_end();

    // Stateful register as the frames left it
    read_table(TABLE_SAL, 2, 1, 2);
    read_table(TABLE_PROGRAM, 1, 1, 17);
    read_table(TABLE_RESULT, 0, 0, 5);
    race_finish();
  endtask

  // ==========================================================================
  // Flow records
  // ==========================================================================
  // Every frame belongs to one flow. With the bucket reasons and the refresh
  // off, a frame is reported only when its record is not valid or holds
  // another signature, and the report names the frame by its number.
  task test_race_flow();
    int unsigned words[4];
    int unsigned hash;
    int unsigned record;
    int unsigned signature;
    race_setup();
    race_flow_setup();

    words     = '{race_key_word(), 0, 0, 0};
    hash      = tb_prog_flow_hash(words, 1);
    record    = hash & 32'hFFFF;
    signature = hash >> 16;

    race_begin();
    race_cycles(60);
    race_word_write(TABLE_FLOW, 0, int'(record), 32'h0000_1234,
                    32'h8000_0000 | ((signature ^ 32'h5A) << 14));
    race_send();
    race_cycles(40);
    race_word_write(TABLE_FLOW, 0, int'(record), 0, 0);
    race_send();
    race_cycles(40);
    race_word_write(TABLE_FLOW, 0, int'(record), 0, 32'hC000_0000 | (signature << 14));
    race_send();
    race_cycles(60);
    race_end();

    read_table(TABLE_FLOW, 0, int'(record), 2);
    race_finish();
  endtask

  // Reports at full rate to every collector, and the last stage turns on
  // the flow watch towards collector 2, hashing the destination address
  task race_flow_setup();
    int unsigned ops[16];
    int unsigned data[4];
    for (int collector = 0; collector < 4; collector++) begin
      bit [15:0] base_addr = REG_RPT_BASE + 16'(collector) * REG_RPT_STRIDE;
      for (int word = 0; word < 11; word++) begin
        reg_write(base_addr + 16'(4 * word), 32'(tb_meta(
                  -1, $sformatf("template%0d_%0d", collector, word), 0)));
      end
      reg_write(base_addr + REG_RPT_RATE, 32'hFFFF_FFFF);
      reg_write(base_addr + REG_RPT_BURST, 32'hFF);
    end
    reg_write(REG_FW_HASH_SEL, 32'h8000_0000 | SOURCE_DST);
    reg_write(REG_FW_TIME_SHIFT, 32'd4);

    tb_prog_clear();
    foreach (ops[k]) ops[k] = 0;
    ops[0] = tb_prog_op(9, 0, tb_prog_opnd(1, 0), tb_prog_opnd(1, 1), 0);
    tb_prog_program(5, 4, ops, 0, 0);
    tb_prog_stage_enable(5, 1);
    data = '{32'hF00, 32'hA00, 0, 0};
    tb_prog_stage_default(5, 4, data);
    send_program();
    reg_write(REG_CTRL, 32'h3);
  endtask

  // ==========================================================================
  // Parse bank switch under traffic
  // ==========================================================================
  // The inactive bank holds the default program with container 18 moved one
  // word down the UDP payload, and stage 0 adds to container 18 on every
  // frame, so each output shows the bank its frame was parsed with.
  task test_race_bank();
    bit [31:0] status;
    int        inactive;
    race_setup();
    reg_read(REG_STATUS, status, 1'b0);
    inactive = status[STATUS_ACTIVE_BANK] ? 0 : 1;
    tb_prog_clear();
    tb_prog_default_parse(inactive, shim_port, dscp_value, dscp_mask);
    race_keys(0);
    race_add_program(0, 5, CONT_PAYLOAD0);
    race_default(0, 5, 32'h0101_0101);
    send_program();
    reg_write(REG_BANK_BASE + 16'(inactive * 16'h1000) + 16'h800 + 16'(4 * CONT_PAYLOAD0),
              32'h8000_0000 | (6 << 10) | (3 << 4) | 32'hF);

    race_begin();
    race_cycles(50);
    tb_prog_bank_switch();
    race_send();
    race_cycles(40);
    tb_prog_bank_switch();
    race_send();
    race_cycles(40);
    tb_prog_bank_switch();
    race_send();
    race_cycles(50);
    race_end();
    reg_read(REG_STATUS, status, 1'b1, 32'h2);
    race_finish();
  endtask

  // ==========================================================================
  // Checksum fields written by a program
  // ==========================================================================
  // The last byte of the outer IPv4 source address names the case of
  // gen_frames.py. Stage 0 writes a TCP checksum field from action data, or
  // shifts a UDP or IPv4 word right by 16, stage 1 shifts it back, which
  // clears the checksum half, and stage 2 adds 0xFFFF for the 0xFFFF form.
  task test_csum_form();
    int unsigned em_sel    [ 4];
    int unsigned em_mask   [ 4];
    int unsigned tcm_sel   [ 4];
    int unsigned tcm_mask  [ 4];
    int unsigned ops       [16];
    int unsigned key       [ 4];
    int unsigned data      [ 4];
    int          containers[ 3];
    standard_setup("csum_form");
    tb_prog_clear();
    tb_prog_em_clear();
    em_sel = '{9, 127, 127, 127};
    em_mask = '{0, 0, 0, 32'hFF};
    tcm_sel = '{127, 127, 127, 127};
    tcm_mask = '{0, 0, 0, 0};
    containers = '{17, 27, 8};
    for (int stage = 0; stage < 3; stage++) begin
      tb_prog_stage_enable(stage, 1);
      tb_prog_stage_keys(stage, em_sel, em_mask, tcm_sel, tcm_mask);
    end

    // Stage 0: programs 1 and 2 set the outer and inner TCP checksum words,
    // 3 to 5 shift the UDP, inner IPv4 and outer IPv4 words right
    foreach (ops[k]) ops[k] = 0;
    ops[0] = tb_prog_op(1, 20, 0, tb_prog_opnd(1, 0), 0);
    tb_prog_program(0, 1, ops, 0, 0);
    ops[0] = tb_prog_op(1, 39, 0, tb_prog_opnd(1, 0), 0);
    tb_prog_program(0, 2, ops, 0, 0);
    for (int k = 0; k < 3; k++) begin
      ops[0] = tb_prog_op(6, containers[k], tb_prog_opnd(0, containers[k]), tb_prog_opnd(2, 16), 0);
      tb_prog_program(0, 3 + k, ops, 0, 0);
      ops[0] = tb_prog_op(5, containers[k], tb_prog_opnd(0, containers[k]), tb_prog_opnd(2, 16), 0);
      tb_prog_program(1, 3 + k, ops, 0, 0);
      ops[0] = tb_prog_op(3, containers[k], tb_prog_opnd(0, containers[k]), tb_prog_opnd(1, 0), 0);
      tb_prog_program(2, 3 + k, ops, 0, 0);
    end

    for (int number = 1; number <= 12; number++) begin
      int unsigned written = (number % 2 == 0) ? 32'hFFFF : 32'h0;
      int          shifted;
      key  = '{0, 0, 0, number};
      data = '{written << 16, 0, 0, 0};
      case (number)
        1, 2:    shifted = -1;
        3, 4:    shifted = 0;
        7, 8:    shifted = 1;
        9, 10:   shifted = 2;
        default: shifted = -2;
      endcase
      if (shifted == -1 || shifted == -2) begin
        if (tb_prog_em_insert(0, key, shifted == -1 ? 1 : 2, data) != 0) begin
          tb_error("exact-match insert failed");
        end
      end else begin
        data = '{0, 0, 0, 0};
        if (tb_prog_em_insert(
                0, key, 3 + shifted, data
            ) != 0 || tb_prog_em_insert(
                1, key, 3 + shifted, data
            ) != 0) begin
          tb_error("exact-match insert failed");
        end
        if (written != 0) begin
          data = '{written, 0, 0, 0};
          if (tb_prog_em_insert(2, key, 3 + shifted, data) != 0) begin
            tb_error("exact-match insert failed");
          end
        end
      end
    end
    send_program();

    env.mac.ready_pct = 80;
    send_frames(0, frame_count);
    check_stage_counters = 1'b1;
    finish();
  endtask
