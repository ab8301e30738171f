// ============================================================================
// tb_test_ecc_meet.svh : errors meeting in one row or flow-record word
// ============================================================================

  // ==========================================================================
  // Errors in two ways of one exact-match row
  // ==========================================================================
  // Stage 0 holds the race key twice in its bank 0 row, in ways 1 and 3,
  // each adding its own action data to a payload word, so the way that hits
  // shows in the frames. A miss runs the default program, which adds to the
  // next payload word. Each step flips both ways, sends frames that look the
  // row up and reads all five ways of the row indirectly. The frames, the
  // stage's hit and miss counters, the logs, ECC_UNCORR, IRQ_STATUS and
  // o_irq are checked against the model, and both ways are written again.
  localparam int EM_ROW_LOW = 1;
  localparam int EM_ROW_HIGH = 3;
  localparam int EM_ROW_WAYS = 5;
  localparam int EM_ROW_FRAMES = 3;
  localparam int EM_ROW_PACE = 48;

  int em_row_next;

  function void em_row_write(int way);
    int unsigned words[17];
    foreach (words[k]) words[k] = 0;
    words[3] = race_key_word();
    words[4] = way == EM_ROW_LOW ? 32'h0000_0011 : 32'h0000_3300;
    words[8] = 32'h8000_0001;
    tb_prog_table_write(TABLE_EM, ECC_RACE_STAGE, race_em_index(0, way), words, 9);
  endfunction

  task em_row_frames(string when);
    if (em_row_next + EM_ROW_FRAMES > frame_count) em_row_next = 0;
    send_frames(em_row_next, EM_ROW_FRAMES, EM_ROW_PACE);
    em_row_next += EM_ROW_FRAMES;
    ecc_logs_and_irq(when);
  endtask

  // Hit and miss counters of the stage
  task em_row_counters();
    bit [31:0] value;
    for (int offset = 0; offset < 16; offset += 4) begin
      reg_read(REG_STAGE_COUNTERS + 16'(16 * ECC_RACE_STAGE + offset), value);
    end
  endtask

  task em_row_step(int low_flips, int high_flips);
    int    ram = ecc_ram_em(ECC_RACE_STAGE, 0);
    string what = $sformatf("%0d flip(s) in way %0d and %0d in way %0d", low_flips, EM_ROW_LOW,
                            high_flips, EM_ROW_HIGH);
    ecc_inject(ram, race_em_index(0, EM_ROW_LOW) & 'hFFFF, low_flips);
    ecc_inject(ram, race_em_index(0, EM_ROW_HIGH) & 'hFFFF, high_flips);
    em_row_frames({what, ", after the frames"});
    em_row_counters();

    // Each read names one way and logs it alone
    for (int way = 0; way < EM_ROW_WAYS; way++) begin
      bit uncorrectable = (way == EM_ROW_LOW && low_flips == 2) ||
                          (way == EM_ROW_HIGH && high_flips == 2);
      ecc_read_entry(TABLE_EM, ECC_RACE_STAGE, race_em_index(0, way), 9, !uncorrectable);
      ecc_check_logs($sformatf("%s, after the read of way %0d", what, way));
    end
    ecc_logs_and_irq({what, ", after the reads of the row"});
    ecc_require_events();
    env.cover_points.sample_ecc_em_row(low_flips, high_flips);

    tb_prog_clear();
    em_row_write(EM_ROW_LOW);
    em_row_write(EM_ROW_HIGH);
    send_program();
    if (mi_dpi_ecc_faults() != 0) begin
      tb_error($sformatf("%s: %0d corrupted words left after the rewrite", what,
                         mi_dpi_ecc_faults()));
    end
    em_row_frames({what, ", row written again"});
  endtask

  task test_ecc_em_row();
    race_setup();
    tb_prog_clear();
    race_keys(ECC_RACE_STAGE);
    race_add_program(ECC_RACE_STAGE, 1, CONT_PAYLOAD0);
    race_add_program(ECC_RACE_STAGE, 2, CONT_PAYLOAD1);
    race_default(ECC_RACE_STAGE, 2, 32'h0001_0000);
    em_row_write(EM_ROW_LOW);
    em_row_write(EM_ROW_HIGH);
    send_program();
    reg_write(REG_IRQ_ENABLE, 32'h3);
    em_row_next = 0;
    em_row_frames("before the flips");
    em_row_counters();

    em_row_step(1, 1);
    em_row_step(1, 2);
    em_row_step(2, 2);
    em_row_step(2, 1);
    race_finish();
  endtask

  // ==========================================================================
  // Flips in another record of a flow-record word meeting its write
  // ==========================================================================
  // Frame 1 of the scrub frames watches record 1, in flow-record word 0. A
  // flow-watched frame of record 1, or a table write of it, reads the word
  // and stores it back. A flip strikes record 2 in the cycle at whose end
  // the word is stored, where it is replaced and never logged, or in the
  // cycle after, where it stays for the next read. The store cycle is found
  // from the RAM word. Records 0 and 3 wait with double flips, which the
  // access logs as one event and stores invalid. Every record of the word
  // is then read indirectly, and frame 1 writes the word back once more.
  localparam int FW_RACE_RECORD = 1;
  localparam int FW_RACE_STRUCK = 2;
  localparam int FW_RACE_WAITING_LOW = 0;
  localparam int FW_RACE_WAITING_HIGH = 3;

  int unsigned fw_race_data;

  function void fw_race_words(output int unsigned words[17]);
    foreach (words[k]) words[k] = 0;
    fw_race_data++;
    words[0] = 32'h0100_0000 + fw_race_data;
    words[1] = 32'h8000_0000 | (32'h4321 << 14);
  endfunction

  // Valid data in every other record of the word, and the waiting flips
  task fw_race_prepare();
    int unsigned words[17];
    tb_prog_clear();
    for (int record = 0; record < ECC_FLOW_PER_WORD; record++) begin
      if (record == FW_RACE_RECORD) continue;
      fw_race_words(words);
      tb_prog_table_write(TABLE_FLOW, 0, record, words, FLOW_WORDS);
    end
    send_program();
    ecc_inject(ECC_RAM_FLOW, FW_RACE_WAITING_LOW, 2);
    ecc_inject(ECC_RAM_FLOW, FW_RACE_WAITING_HIGH, 2);
  endtask

  // Sends frame 1 alone and, when flips is nonzero, flips record 2 strike
  // cycles after the frame's deciding beat. The flip lands in the model only
  // when the frame stored the word before it. Returns the cycle after the
  // deciding beat in which the RAM took the word, or -1.
  task fw_race_frame(int flips, int strike, output int stored);
    tb_frame         frame;
    ecc_flip_t       flip;
    int unsigned     syndrome;
    longint unsigned raw;
    ecc_watch_arm(ECC_RAM_FLOW, 0, FW_RACE_RECORD / ECC_FLOW_PER_WORD);
    @(tick);
    frame = make_frame(FW_RACE_RECORD);
    env.tm.push(frame);
    while (!frame.decided && !stop_request) @(tick);
    if (flips > 0) begin
      flip = ecc_race_flip(ECC_RAM_FLOW, FW_RACE_STRUCK, flips, syndrome, raw);
      if (cycle > frame.decide_cycle + longint'(strike)) begin
        tb_error($sformatf("fw_race: flip due %0d cycles after the frame, too late", strike));
      end
      wait_until_cycle(frame.decide_cycle + longint'(strike));
      ecc_flips.push_back(flip);
      @(tick);
    end
    wait_quiet();
    ecc_watch_on = 1'b0;
    stored = ecc_watch_change < 0 ? -1 : int'(ecc_watch_change - frame.decide_cycle);
    if (flips > 0) begin
      bit kept = strike >= stored;
      tb_note($sformatf("fw_race: record %0d, %0d flip(s) %0d cycles after the frame, %s",
                        FW_RACE_STRUCK, flips, strike, kept ? "kept" : "overwritten"));
      if (kept) begin
        mi_dpi_ecc_inject(ECC_RAM_FLOW, FW_RACE_STRUCK, flips, syndrome, raw[31:0], raw[63:32]);
        ecc_rams_hit.push_back(ECC_RAM_FLOW);
      end
    end
  endtask

  task fw_race_write(int flips, int strike, output int stored);
    int unsigned words[17];
    fw_race_words(words);
    ecc_race_command(TABLE_FLOW, 0, FW_RACE_RECORD, words, FLOW_WORDS, ECC_RAM_FLOW,
                     FW_RACE_STRUCK, flips, strike, stored);
  endtask

  // One access with a flip in the store cycle (after_store 0) or the cycle
  // after, then the records, the logs and a frame that cleans the word
  task fw_race_step(bit by_write, int flips, bit after_store, int store);
    int    stored;
    int    strike = after_store ? store : store - 1;
    string what = $sformatf("%s, %0d flip(s) in the %s", by_write ? "table write" : "frame", flips,
                            after_store ? "cycle after the store" : "store cycle");
    fw_race_prepare();
    if (by_write) fw_race_write(flips, strike, stored);
    else fw_race_frame(flips, strike, stored);
    if (stored != store) begin
      tb_error($sformatf("fw_race: %s, word stored at %0d, not %0d", what, stored, store));
    end
    ecc_logs_and_irq({what, ", after the access"});
    for (int record = 0; record < ECC_FLOW_PER_WORD; record++) begin
      bit unknown = record == FW_RACE_STRUCK && after_store && flips == 2;
      ecc_read_entry(TABLE_FLOW, 0, record, FLOW_WORDS, !unknown);
    end
    ecc_logs_and_irq({what, ", after the reads of the word"});
    fw_race_frame(0, 0, stored);
    ecc_logs_and_irq({what, ", after the frame that writes the word back"});
    fw_word_require_clean(what);
    ecc_require_events();
    env.cover_points.sample_ecc_flow_race(by_write, after_store, flips);
  endtask

  task test_fw_word_race();
    int frame_store;
    int write_store;
    standard_setup("fw_scrub");
    load_watch_program();
    configure_watch(32'hFFFF_FFFF, 255);
    reg_write(REG_IRQ_ENABLE, 32'h3);
    env.axil.delay_max = 0;
    env.axil.ready_pct = 100;
    send_frames(0, FW_WORD_RECORDS, FW_WORD_PACE);
    ecc_logs_and_irq("before the flips");

    // Store cycles of a frame and of a table write, with no flip
    fw_race_frame(0, 0, frame_store);
    fw_race_write(0, 0, write_store);
    $display("MEASURE fw_word_race frame_store=%0d write_store=%0d", frame_store, write_store);
    if (frame_store < 1 || write_store < 1) begin
      tb_error($sformatf("fw_race: stored %0d cycles after the frame, %0d after the command",
                         frame_store, write_store));
      finish();
      return;
    end

    for (int flips = 2; flips >= 1; flips--) begin
      fw_race_step(1'b0, flips, 1'b0, frame_store);
      fw_race_step(1'b0, flips, 1'b1, frame_store);
      fw_race_step(1'b1, flips, 1'b0, write_store);
      fw_race_step(1'b1, flips, 1'b1, write_store);
    end

    send_frames(0, FW_WORD_RECORDS, FW_WORD_PACE);
    ecc_logs_and_irq("after the flips");
    for (int record = 0; record < FW_WORD_RECORDS; record++) begin
      read_table(TABLE_FLOW, 0, record, FLOW_WORDS);
    end
    finish();
  endtask

  // ==========================================================================
  // Errors in two ways of a bank 1 row met by the scrub walk
  // ==========================================================================
  // Stage 0 holds the race key in ways 1 and 3 of its bank 1 row and nothing
  // in its bank 0 row. Each copy adds its own action data to Ethernet word 2
  // (source address bytes 2 to 5), which every build maps, and a miss adds
  // to word 1. Each step flips both ways and sends frames, whose lookups log
  // the bank 1 row once per read. The walk then passes every table once. A
  // scrub slot reads one way, so each bad way is its own event: a corrected
  // way is written back and an uncorrectable one stays, and later lookups of
  // the row log only what stayed. The walk reads the ways of a row from way
  // 0 up, so the model scrubs way 1 before way 3, and ECC_ADDR and ECC_INFO
  // must then name way 3. Frames, counters, reads
  // of all five ways, the logs, ECC_UNCORR, IRQ_STATUS and o_irq are
  // checked.
  localparam int EM_SCRUB_BANK = 1;
  localparam int EM_SCRUB_CONT_HIT = 2;
  localparam int EM_SCRUB_CONT_MISS = 1;
  localparam int EM_SCRUB_SPACING = 16;
  localparam int EM_SCRUB_WALK = WALK_SLOTS_TO_FLOW + mi_pkg::FW_RECORDS / ECC_FLOW_PER_WORD;
  localparam int EM_SCRUB_EM_SLOTS = 2 * mi_pkg::EM_ROWS * 5;

  // The walk is parked halfway between the end of the stage 0 exact-match
  // words and the end of the walk, so a pass of the whole walk from there
  // meets those words once with a wide margin on both sides
  localparam int EM_SCRUB_PARK = EM_SCRUB_EM_SLOTS + (EM_SCRUB_WALK - EM_SCRUB_EM_SLOTS) / 2;

  function int em_scrub_index(int way);
    return race_em_index(EM_SCRUB_BANK, way);
  endfunction

  function void em_scrub_write(int way);
    int unsigned words[17];
    foreach (words[k]) words[k] = 0;
    words[3] = race_key_word();
    words[4] = way == EM_ROW_LOW ? 32'h0000_0011 : 32'h0000_3300;
    words[8] = 32'h8000_0001;
    tb_prog_table_write(TABLE_EM, ECC_RACE_STAGE, em_scrub_index(way), words, 9);
  endfunction

  // Scrub at the shortest interval for the time of the given slots
  task em_scrub_run(int slots);
    longint start;
    reg_write(REG_CTRL, 32'h4);
    start = cycle;
    ecc_idle_until(start + longint'(slots) * longint'(EM_SCRUB_SPACING));
    reg_write(REG_CTRL, 32'h0);
    wait_cycles(4 * EM_SCRUB_SPACING);
  endtask

  // The walk met the lower way first
  task em_scrub_place(int ram, string what);
    bit [31:0]   address;
    bit [31:0]   info;
    int unsigned model_address;
    int unsigned model_info;
    int          low = em_scrub_index(EM_ROW_LOW) & 'hFFFF;
    int          high = em_scrub_index(EM_ROW_HIGH) & 'hFFFF;
    reg_read(REG_ECC_LOG + 16'(16 * ram + 8), address, 1'b0);
    reg_read(REG_ECC_LOG + 16'(16 * ram + 12), info, 1'b0);
    mi_dpi_ecc_scrub(ram, low, low);
    mi_dpi_ecc_scrub(ram, high, high);
    void'(mi_dpi_reg_read(32'(REG_ECC_LOG) + 32'(16 * ram + 8), model_address));
    void'(mi_dpi_reg_read(32'(REG_ECC_LOG) + 32'(16 * ram + 12), model_info));
    if (model_address != address || model_info != info || 16'(address) != 16'(high)) begin
      tb_error($sformatf({"%s: after the walk ECC_ADDR 0x%0h and ECC_INFO 0x%0h, expected",
                          " 0x%0h and 0x%0h from way %0d scrubbed after way %0d"}, what, address,
                         info, model_address, model_info, EM_ROW_HIGH, EM_ROW_LOW));
    end
  endtask

  task em_scrub_step(int low_flips, int high_flips);
    int    ram = ecc_ram_em(ECC_RACE_STAGE, EM_SCRUB_BANK);
    string what = $sformatf("bank %0d, %0d flip(s) in way %0d and %0d in way %0d", EM_SCRUB_BANK,
                            low_flips, EM_ROW_LOW, high_flips, EM_ROW_HIGH);
    ecc_inject(ram, em_scrub_index(EM_ROW_LOW) & 'hFFFF, low_flips);
    ecc_inject(ram, em_scrub_index(EM_ROW_HIGH) & 'hFFFF, high_flips);
    em_row_frames({what, ", lookups before the scrub"});
    em_row_counters();

    em_scrub_run(EM_SCRUB_WALK);
    em_scrub_place(ram, what);
    ecc_logs_and_irq({what, ", after the scrub"});

    em_row_frames({what, ", lookups after the scrub"});
    em_row_counters();
    for (int way = 0; way < EM_ROW_WAYS; way++) begin
      bit uncorrectable = (way == EM_ROW_LOW && low_flips == 2) ||
                          (way == EM_ROW_HIGH && high_flips == 2);
      ecc_read_entry(TABLE_EM, ECC_RACE_STAGE, em_scrub_index(way), 9, !uncorrectable);
      ecc_check_logs($sformatf("%s, after the read of way %0d", what, way));
    end
    ecc_logs_and_irq({what, ", after the reads of the row"});
    ecc_require_events();
    env.cover_points.sample_ecc_em_scrub(low_flips, high_flips);

    tb_prog_clear();
    em_scrub_write(EM_ROW_LOW);
    em_scrub_write(EM_ROW_HIGH);
    send_program();
    if (mi_dpi_ecc_faults() != 0) begin
      tb_error($sformatf("%s: %0d corrupted words left after the rewrite", what,
                         mi_dpi_ecc_faults()));
    end
    em_row_frames({what, ", row written again"});
  endtask

  task test_ecc_em_scrub();
    race_setup();
    tb_prog_clear();
    race_keys(ECC_RACE_STAGE);
    race_add_program(ECC_RACE_STAGE, 1, EM_SCRUB_CONT_HIT);
    race_add_program(ECC_RACE_STAGE, 2, EM_SCRUB_CONT_MISS);
    race_default(ECC_RACE_STAGE, 2, 32'h0001_0000);
    em_scrub_write(EM_ROW_LOW);
    em_scrub_write(EM_ROW_HIGH);
    send_program();
    reg_write(REG_IRQ_ENABLE, 32'h3);
    reg_write(REG_SCRUB_INTERVAL, 32'(EM_SCRUB_SPACING));
    em_row_next = 0;
    em_scrub_run(EM_SCRUB_PARK);
    em_row_frames("before the flips");
    em_row_counters();

    em_scrub_step(1, 1);
    em_scrub_step(1, 2);
    em_scrub_step(2, 1);
    em_scrub_step(2, 2);
    $display("MEASURE ecc_em_scrub walk_slots=%0d park=%0d spacing=%0d", EM_SCRUB_WALK,
             EM_SCRUB_PARK, EM_SCRUB_SPACING);
    finish();
  endtask
