// ============================================================================
// tb_test_ecc_race.svh : bit flips meeting table writes and frame reads
// ============================================================================

  localparam int ECC_RACE_STAGE = 0;
  localparam int ECC_RACE_WORD = 7;
  localparam int ECC_RACE_LEAD = 120;
  localparam int ECC_RACE_DRAIN = 400;

  int unsigned ecc_race_data;

  // RAM word and bit offset of entry loc, as ecc_inject places them
  function void ecc_race_place(int ram, int loc, output int way, output int word,
                               output int offset);
    way    = 0;
    word   = loc;
    offset = 0;
    if (ecc_kind_of(ram) == ECC_KIND_EM) begin
      way  = loc & 7;
      word = (loc >> 7) & 'h1FF;
    end else if (ecc_kind_of(ram) == ECC_KIND_FLOW) begin
      word   = loc / ECC_FLOW_PER_WORD;
      offset = (loc % ECC_FLOW_PER_WORD) * ecc_code_width(ram);
    end
  endfunction

  // Flip pattern of one or two bits of entry loc, as ecc_inject draws it
  function ecc_flip_t ecc_race_flip(int ram, int loc, int flips, output int unsigned syndrome,
                                    output longint unsigned raw);
    ecc_flip_t flip;
    int        offset;
    int        code_w = ecc_code_width(ram);
    int        data_w = ecc_data_width(ram);
    flip.ram = ram;
    raw      = 0;
    ecc_race_place(ram, loc, flip.way, flip.word, offset);
    flip.bit_a = int'($urandom_range(code_w - 1));
    flip.bit_b = -1;
    if (flips == 2) begin
      do begin
        flip.bit_b = int'($urandom_range(code_w - 1));
      end while (flip.bit_b == flip.bit_a);
      if (flip.bit_a < data_w && flip.bit_a < 64) raw[flip.bit_a] = 1'b1;
      if (flip.bit_b < data_w && flip.bit_b < 64) raw[flip.bit_b] = 1'b1;
    end
    syndrome = ecc_syndrome(ram, flip.bit_a, flip.bit_b);
    flip.bit_a += offset;
    if (flip.bit_b >= 0) flip.bit_b += offset;
    return flip;
  endfunction

  // --------------------------------------------------------------------------
  // Flip against a table write
  // --------------------------------------------------------------------------
  // Writes entry index of a table by a table command and, when flips is
  // nonzero, flips bits of entry loc of RAM ram strike cycles after the
  // command was performed. The flip lands in the model only when the write
  // stored the word before it. Returns the cycle after the command in which
  // the RAM took the word, or -1 when the word never changed.
  task ecc_race_command(int table_code, int stage, int index, int unsigned words[17], int count,
                        int ram, int loc, int flips, int strike, output int stored);
    tb_axil_req      command;
    ecc_flip_t       flip;
    int unsigned     syndrome;
    longint unsigned raw;
    int              way;
    int              word;
    int              offset;
    reg_write(REG_TBL_INDEX, 32'(index));
    for (int w = 0; w < count; w++) reg_write(REG_TBL_WDATA + 16'(4 * w), words[w]);
    wait_quiet(8);
    ecc_race_place(ram, loc, way, word, offset);
    ecc_watch_arm(ram, way, word);
    @(tick);
    command = env.axil.write(REG_TBL_CMD, 32'h1 | (32'(table_code) << 4) | (32'(stage) << 8));
    while (!command.aw_done || !command.w_done) @(tick);
    if (flips > 0) begin
      flip = ecc_race_flip(ram, loc, flips, syndrome, raw);
      wait_until_cycle(command.perform_cycle + longint'(strike));
      ecc_flips.push_back(flip);
      @(tick);
    end
    wait_req(command);
    poll_status(REG_TBL_STATUS, TBL_STATUS_BUSY, "TBL_STATUS.busy");
    ecc_watch_on = 1'b0;
    stored = ecc_watch_change < 0 ? -1 : int'(ecc_watch_change - command.perform_cycle);
    if (flips > 0) begin
      bit kept = strike >= stored;
      tb_note($sformatf(
              "ecc_race: RAM %0d entry 0x%0h, %0d flip(s) at bits %0d %0d, %0d cycles after the command, %s",
              ram,
              loc,
              flips,
              flip.bit_a,
              flip.bit_b,
              strike,
              kept ? "kept" : "overwritten"
              ));
      if (kept) begin
        mi_dpi_ecc_inject(ram, loc, flips, syndrome, raw[31:0], raw[63:32]);
        ecc_rams_hit.push_back(ram);
      end
    end
  endtask

  task ecc_race_write(int flips, int strike, output int stored);
    int unsigned words[17];
    foreach (words[k]) words[k] = 0;
    ecc_race_data++;
    words[0] = 32'h600D_0000 + ecc_race_data;
    words[1] = 32'h0F0F_0000 + ecc_race_data;
    ecc_race_command(TABLE_SAL, ECC_RACE_STAGE, ECC_RACE_WORD, words, 2,
                     ecc_ram_sal(ECC_RACE_STAGE), ECC_RACE_WORD, flips, strike, stored);
  endtask

  task ecc_race_on_write(int flips, int store);
    int stored;
    ecc_race_write(flips, store - 1, stored);
    if (stored != store) tb_error($sformatf("ecc_race: write stored at %0d, not %0d", stored, store));
    read_table(TABLE_SAL, ECC_RACE_STAGE, ECC_RACE_WORD, 2);
    ecc_check_logs("after a flip in the cycle of the write");
    ecc_race_write(flips, store, stored);
    if (stored != store) tb_error($sformatf("ecc_race: write stored at %0d, not %0d", stored, store));
    ecc_read_entry(TABLE_SAL, ECC_RACE_STAGE, ECC_RACE_WORD, 2, flips == 1);
    ecc_check_logs("after a flip in the cycle after the write");
    env.cover_points.sample_ecc_race(1'b1, flips);
  endtask

  // --------------------------------------------------------------------------
  // Flip against frame reads
  // --------------------------------------------------------------------------
  // Flips the exact-match entry of the race key while frames carrying the
  // key arrive in every cycle, and places the flip among the frames like a
  // command. A double-bit flip turns hits into misses, which the outputs
  // show. A single-bit flip leaves the outputs alone, so its place is the
  // one that gives the corrected count the block logged.
  task ecc_race_on_frames(int flips);
    tb_axil_req      inject;
    ecc_flip_t       flip;
    int unsigned     syndrome;
    longint unsigned raw;
    bit [31:0]       count;
    int              index = race_em_index(0, 1);
    int              ram = ecc_ram_em(ECC_RACE_STAGE, 0);
    race_begin();
    race_cycles(60);
    flip = ecc_race_flip(ram, index & 'hFFFF, flips, syndrome, raw);
    ecc_flips.push_back(flip);
    race_tick();
    inject              = new();
    inject.addr         = RACE_INJECT;
    inject.issue_cycle  = cycle - longint'(ECC_RACE_LEAD);
    inject.finish_cycle = cycle;
    inject.tbl_wdata    = '{default: 0};
    inject.tbl_wdata[0] = ram;
    inject.tbl_wdata[1] = index & 'hFFFF;
    inject.tbl_wdata[2] = flips;
    inject.tbl_wdata[3] = syndrome;
    inject.tbl_wdata[4] = raw[31:0];
    inject.tbl_wdata[5] = raw[63:32];
    inject.tbl_wdata[6] = RACE_ANY_COUNT;
    env.axil.deferred.push_back(inject);
    race_cycles(60);
    race_feeding = 1'b0;
    repeat (ECC_RACE_DRAIN) @(tick);
    if (flips == 1) begin
      reg_read(REG_ECC_LOG + 16'(16 * ram), count, 1'b0);
      inject.tbl_wdata[6] = count;
    end
    race_end();
    ecc_rams_hit.push_back(ram);
    ecc_check_logs($sformatf("after %0d flip(s) among the frames", flips));
    env.cover_points.sample_ecc_race(1'b0, flips);

    // The entry written again, clean
    tb_prog_clear();
    race_em_write(ECC_RACE_STAGE, index, 1'b1);
    send_program();
  endtask

  // ==========================================================================
  // Flips meeting a table write and frame reads
  // ==========================================================================
  // A stateful word is written by table commands, and a double and then a
  // single-bit flip strike it once in the cycle in which the write stores
  // it and once in the cycle after. Then the exact-match entry that every
  // frame hits takes a double and then a single-bit flip among back-to-back
  // frames. The logs, IRQ_STATUS, TBL_STATUS and the frames are checked
  // against the model.
  task test_ecc_race();
    int store;
    race_setup();
    tb_prog_clear();
    race_keys(ECC_RACE_STAGE);
    race_add_program(ECC_RACE_STAGE, 1, CONT_PAYLOAD0);
    race_add_program(ECC_RACE_STAGE, 2, CONT_PAYLOAD1);
    race_default(ECC_RACE_STAGE, 2, 32'h0001_0000);
    race_em_write(ECC_RACE_STAGE, race_em_index(0, 1), 1'b1);
    send_program();
    env.axil.delay_max = 0;
    env.axil.ready_pct = 100;
    ecc_check_logs("before the flips");

    // The cycle in which a table write stores the word
    ecc_race_write(0, 0, store);
    $display("MEASURE ecc_race store=%0d", store);
    if (store <= 1) tb_error($sformatf("ecc_race: write stored %0d cycles after the command", store));

    ecc_race_on_write(2, store);
    ecc_race_on_write(1, store);
    ecc_race_write(0, 0, store);
    ecc_require_events();

    ecc_race_on_frames(2);
    ecc_race_on_frames(1);
    ecc_require_events();

    reg_write(REG_IRQ_STATUS, 32'h3F);
    reg_write(REG_ECC_UNCORR, 32'h7FFF_FFFF);
    ecc_check_logs("at the end");
    race_finish();
  endtask

  // ==========================================================================
  // Flips meeting table writes of the other tables
  // ==========================================================================
  // Stage 0 hits the race key in exact-match bank 0 way 1 and runs program
  // 1. Stage 1 holds no exact-match entry and hits ternary entry 0, whose
  // result runs program 2. The last stage tracks the flow of the race
  // frames in one record. A miss in either stage runs a default program
  // that adds to another payload word, so a lost entry shows in the frames.
  localparam int ECC_TABLES_FRAMES = 2;
  localparam int ECC_TABLES_PACE = 48;
  localparam int ECC_TABLES_TCM_STAGE = 1;

  int          ecc_tables_frame;
  int unsigned ecc_tables_record;
  int unsigned ecc_tables_signature;

  // Entry of one table that the race frames read, with new data on every
  // call so that each write changes the RAM word
  function void ecc_tables_entry(int table_code, output int stage, output int index,
                                 output int ram, output int loc, output int count,
                                 output int unsigned words[17]);
    foreach (words[k]) words[k] = 0;
    ecc_race_data++;
    case (table_code)
      TABLE_EM: begin
        stage    = ECC_RACE_STAGE;
        index    = race_em_index(0, 1);
        ram      = ecc_ram_em(stage, 0);
        loc      = index & 'hFFFF;
        count    = 9;
        words[3] = race_key_word();
        words[4] = 32'h0100_0011;
        words[5] = 32'h5A5A_0000 + ecc_race_data;
        words[8] = 32'h8000_0001;
      end
      TABLE_RESULT: begin
        stage    = ECC_TABLES_TCM_STAGE;
        index    = 0;
        ram      = ecc_ram_tcm(stage);
        loc      = index;
        count    = 5;
        words[0] = 32'h0000_0011;
        words[1] = 32'hA5A5_0000 + ecc_race_data;
        words[4] = 2;
      end
      TABLE_PROGRAM: begin
        stage     = ECC_RACE_STAGE;
        index     = 1;
        ram       = ecc_ram_act(stage);
        loc       = index;
        count     = 17;
        words[0]  = tb_prog_op(3, CONT_PAYLOAD0, tb_prog_opnd(0, CONT_PAYLOAD0),
                               tb_prog_opnd(1, 0), 0);
        // A no-operation whose unused fields carry the count
        words[15] = (ecc_race_data & 32'hFF_FFFF) << 4;
      end
      default: begin
        stage    = 0;
        index    = int'(ecc_tables_record);
        ram      = ECC_RAM_FLOW;
        loc      = index;
        count    = 2;
        words[0] = ecc_race_data & 32'h3FFF_FFFF;
        words[1] = 32'h8000_0000 | (ecc_tables_signature << 14);
      end
    endcase
  endfunction

  task ecc_tables_write(int table_code, int flips, int strike, output int stored);
    int          stage;
    int          index;
    int          ram;
    int          loc;
    int          count;
    int unsigned words[17];
    ecc_tables_entry(table_code, stage, index, ram, loc, count, words);
    ecc_race_command(table_code, stage, index, words, count, ram, loc, flips, strike, stored);
  endtask

  // Frames that read every entry under test, then the logs and o_irq
  task ecc_tables_frames_and_logs(string when);
    if (ecc_tables_frame + ECC_TABLES_FRAMES > frame_count) ecc_tables_frame = 0;
    send_frames(ecc_tables_frame, ECC_TABLES_FRAMES, ECC_TABLES_PACE);
    ecc_tables_frame += ECC_TABLES_FRAMES;
    ecc_logs_and_irq(when);
  endtask

  // The interrupt bits are cleared after each check, so every check sees
  // only the events since the one before
  task ecc_logs_and_irq(string when);
    bit [31:0] status;
    bit [31:0] enable;
    wait_quiet();
    ecc_check_logs(when);
    reg_read(REG_IRQ_ENABLE, enable);
    reg_read(REG_IRQ_STATUS, status);
    wait_cycles(2);
    if (irq_level != |(status & enable) || irq_level != (mi_dpi_irq() != 0)) begin
      tb_error($sformatf("o_irq %0d with IRQ_STATUS 0x%0h and IRQ_ENABLE 0x%0h, model %0d %s",
                         irq_level, status, enable, mi_dpi_irq(), when));
    end
    reg_write(REG_IRQ_STATUS, 32'h3);
    reg_write(REG_ECC_UNCORR, 32'h7FFF_FFFF);
  endtask

  task ecc_tables_read(int table_code, bit check_data);
    int          stage;
    int          index;
    int          ram;
    int          loc;
    int          count;
    int unsigned words[17];
    ecc_tables_entry(table_code, stage, index, ram, loc, count, words);
    ecc_read_entry(table_code, stage, index, count, check_data);
  endtask

  // A flip in the cycle at whose end the write stores the word, then one in
  // the cycle after, each followed by frames and an indirect read
  task ecc_tables_on_write(int table_code, int flips, int store);
    int    stored;
    string what = $sformatf("table %0d, %0d flip(s)", table_code, flips);
    ecc_tables_write(table_code, flips, store - 1, stored);
    if (stored != store) begin
      tb_error($sformatf("ecc_race: %s, write stored at %0d, not %0d", what, stored, store));
    end
    ecc_tables_frames_and_logs({what, " in the cycle of the write"});
    ecc_tables_read(table_code, 1'b1);
    ecc_check_logs({what, " in the cycle of the write, after the indirect read"});

    ecc_tables_write(table_code, flips, store, stored);
    if (stored != store) begin
      tb_error($sformatf("ecc_race: %s, write stored at %0d, not %0d", what, stored, store));
    end
    ecc_tables_frames_and_logs({what, " in the cycle after the write"});
    ecc_tables_read(table_code, flips == 1);
    ecc_check_logs({what, " in the cycle after the write, after the indirect read"});
    env.cover_points.sample_ecc_race_table(table_code, 1'b1, flips);
  endtask

  // A flow-record write over an error already in its word, in another
  // record and then in the record written
  task ecc_tables_flow_word(int flips);
    int    neighbour = int'(ecc_tables_record ^ 1);
    int    stored;
    string what = $sformatf("%0d flip(s) already in the word", flips);
    ecc_inject(ECC_RAM_FLOW, neighbour, flips);
    ecc_tables_write(TABLE_FLOW, 0, 0, stored);
    ecc_tables_frames_and_logs({what, ", another record"});
    ecc_read_entry(TABLE_FLOW, 0, neighbour, 2, flips == 1);
    ecc_check_logs({what, ", another record, after the indirect read"});
    env.cover_points.sample_ecc_race_table(TABLE_FLOW, 1'b0, flips);

    ecc_inject(ECC_RAM_FLOW, int'(ecc_tables_record), flips);
    ecc_tables_write(TABLE_FLOW, 0, 0, stored);
    ecc_tables_frames_and_logs({what, ", the record written"});
    ecc_tables_read(TABLE_FLOW, 1'b1);
    ecc_check_logs({what, ", the record written, after the indirect read"});
  endtask

  // The other record of the word holds data, so that a merge that loses
  // it shows in a read
  task ecc_tables_neighbour_write();
    int unsigned words[17];
    foreach (words[k]) words[k] = 0;
    words[0] = 32'h0000_5678;
    words[1] = 32'h8000_0000 | (32'h1234 << 14);
    tb_prog_clear();
    tb_prog_table_write(TABLE_FLOW, 0, int'(ecc_tables_record ^ 1), words, 2);
    send_program();
  endtask

  task test_ecc_race_tables();
    int          store;
    int          stored;
    int unsigned key[4];
    int          tables[4];
    race_setup();
    race_flow_setup();
    key                  = '{race_key_word(), 0, 0, 0};
    ecc_tables_record    = tb_prog_flow_hash(key, 1) & 32'hFFFF;
    ecc_tables_signature = tb_prog_flow_hash(key, 1) >> 16;

    tb_prog_clear();
    race_keys(ECC_RACE_STAGE);
    race_add_program(ECC_RACE_STAGE, 1, CONT_PAYLOAD0);
    race_add_program(ECC_RACE_STAGE, 2, CONT_PAYLOAD1);
    race_default(ECC_RACE_STAGE, 2, 32'h0001_0000);
    race_em_write(ECC_RACE_STAGE, race_em_index(0, 1), 1'b1);
    race_keys(ECC_TABLES_TCM_STAGE);
    race_add_program(ECC_TABLES_TCM_STAGE, 2, CONT_PAYLOAD0);
    race_add_program(ECC_TABLES_TCM_STAGE, 3, CONT_PAYLOAD1);
    race_default(ECC_TABLES_TCM_STAGE, 3, 32'h0020_0000);
    race_tcam_write(ECC_TABLES_TCM_STAGE, 0, race_key_word());
    race_result_write(ECC_TABLES_TCM_STAGE, 0, 2, 32'h0000_0011);
    send_program();
    ecc_tables_neighbour_write();
    reg_write(REG_IRQ_ENABLE, 32'h3);
    env.axil.delay_max = 0;
    env.axil.ready_pct = 100;
    ecc_tables_frames_and_logs("before the flips");

    // Each table: the cycle in which a table write stores the word, then
    // double and single flips in that cycle and the one after
    tables = '{TABLE_EM, TABLE_RESULT, TABLE_PROGRAM, TABLE_FLOW};
    foreach (tables[t]) begin
      ecc_tables_write(tables[t], 0, 0, store);
      $display("MEASURE ecc_race table=%0d store=%0d", tables[t], store);
      if (store < 1) begin
        tb_error($sformatf("ecc_race: table %0d write stored %0d cycles after the command",
                           tables[t], store));
        continue;
      end
      ecc_tables_on_write(tables[t], 2, store);
      ecc_tables_on_write(tables[t], 1, store);
      ecc_tables_write(tables[t], 0, 0, stored);
      ecc_tables_frames_and_logs($sformatf("table %0d clean", tables[t]));
      ecc_require_events();
    end

    // Flow-record writes over errors already in the word
    ecc_tables_flow_word(2);
    ecc_tables_flow_word(1);
    ecc_tables_neighbour_write();
    ecc_tables_frames_and_logs("after the flow-record word was rewritten");
    ecc_require_events();

    if (mi_dpi_ecc_faults() != 0) begin
      tb_error($sformatf("%0d corrupted words left at the end", mi_dpi_ecc_faults()));
    end
    race_finish();
  endtask

  // ==========================================================================
  // Errors in the other records of a flow-watched frame's word
  // ==========================================================================
  // The eight flows of the scrub frames hold records 0 to 7, flow-record
  // words 0 and 1, and frame n belongs to record n. Each step flips records
  // of one word, its frame's own record among them or not, and sends that
  // frame alone. Its report, the logs, IRQ_STATUS, o_irq and an indirect
  // read of every record of the word are then checked against the model.
  localparam int FW_WORD_RECORDS = 8;
  localparam int FW_WORD_PACE = 48;

  // flips[k] single or double flips in record k of the word from record first
  task fw_word_inject(int first, int flips[ECC_FLOW_PER_WORD]);
    foreach (flips[k]) begin
      if (flips[k] > 0) ecc_inject(ECC_RAM_FLOW, first + k, flips[k]);
    end
  endtask

  // The frame wrote the word back, so no flip may be left in the model
  task fw_word_require_clean(string what);
    if (mi_dpi_ecc_faults() != 0) begin
      tb_error($sformatf("%s: %0d corrupted records left by the frame", what,
                         mi_dpi_ecc_faults()));
    end
  endtask

  // flips[k] single or double flips in record k of the word of the frame
  task fw_word_step(int frame, int flips[ECC_FLOW_PER_WORD], string what);
    int first = frame - frame % ECC_FLOW_PER_WORD;
    fw_word_inject(first, flips);
    send_frames(frame, 1, FW_WORD_PACE);
    ecc_logs_and_irq({what, ", after the frame"});
    for (int k = 0; k < ECC_FLOW_PER_WORD; k++) begin
      read_table(TABLE_FLOW, 0, first + k, FLOW_WORDS);
    end
    ecc_check_logs({what, ", after the reads of the word"});
    fw_word_require_clean(what);
  endtask

  // The same flips met first by an indirect read of the record, which logs
  // the word and leaves it as it is, then by the record's frame
  task fw_word_read_step(int record, int flips[ECC_FLOW_PER_WORD], string what);
    fw_word_inject(record - record % ECC_FLOW_PER_WORD, flips);
    read_table(TABLE_FLOW, 0, record, FLOW_WORDS);
    ecc_logs_and_irq({what, ", after the read"});
    send_frames(record, 1, FW_WORD_PACE);
    ecc_logs_and_irq({what, ", after the frame"});
    fw_word_require_clean(what);
  endtask

  task test_fw_word_errors();
    standard_setup("fw_scrub");
    load_watch_program();
    configure_watch(32'hFFFF_FFFF, 255);
    reg_write(REG_IRQ_ENABLE, 32'h3);
    send_frames(0, FW_WORD_RECORDS, FW_WORD_PACE);
    ecc_logs_and_irq("before the flips");

    // One other record of the word
    fw_word_step(1, '{1, 0, 0, 0}, "single flip in another record");
    fw_word_step(1, '{0, 0, 2, 0}, "double flip in another record");

    // Two records with errors of one kind, count once
    fw_word_step(2, '{0, 0, 1, 1}, "single flips in the frame's record and another");
    fw_word_step(4, '{0, 2, 0, 2}, "double flips in two other records");

    // Both kinds, shown by the first uncorrectable record
    fw_word_step(5, '{1, 2, 0, 0}, "single flip below a double in the frame's record");
    fw_word_step(0, '{0, 1, 2, 0}, "single and double flips in two other records");
    fw_word_step(3, '{0, 2, 1, 2}, "double flip below the frame's own double");

    // Indirect reads of the word
    fw_word_read_step(6, '{0, 0, 0, 2}, "double flip in another record, read");
    fw_word_read_step(1, '{0, 1, 1, 0}, "single flips in the read record and another");
    ecc_require_events();

    // Every flow again
    send_frames(0, FW_WORD_RECORDS, FW_WORD_PACE);
    ecc_logs_and_irq("after the flips");
    for (int index = 0; index < FW_WORD_RECORDS; index++) begin
      read_table(TABLE_FLOW, 0, index, FLOW_WORDS);
    end
    finish();
  endtask
