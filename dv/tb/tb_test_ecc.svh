  // ==========================================================================
  // Table RAM errors, scrub and the ECC log
  // ==========================================================================

  // Frames this far apart never meet in the forwarding of a stateful array
  // or the flow records, so every read of a bad word is used and logged.
  localparam int ECC_PACE_DEFAULT = 48;
  localparam int ECC_SCRUB_SPACING = 16;

  // Scrub slots of one stage ahead of its stateful array: both exact-match
  // banks, the ternary results and the action programs
  localparam int ECC_SLOTS_TO_SAL = 2 * 512 * 5 + 64 + 32;

  int ecc_rams_hit[$];

  function int ecc_ram_em(int stage, int bank);
    return 5 * stage + bank;
  endfunction

  function int ecc_ram_tcm(int stage);
    return 5 * stage + 2;
  endfunction

  function int ecc_ram_act(int stage);
    return 5 * stage + 3;
  endfunction

  function int ecc_ram_sal(int stage);
    return 5 * stage + 4;
  endfunction

  // --------------------------------------------------------------------------
  // Injection
  // --------------------------------------------------------------------------

  // Flips one or two random bits of the word holding entry loc and gives
  // the model the flips, the syndrome and the data bits they change
  task ecc_inject(int ram, int loc, int flips);
    ecc_flip_t       flip;
    int              code_w = ecc_code_width(ram);
    int              data_w = ecc_data_width(ram);
    int              offset = 0;
    longint unsigned raw = 0;
    int unsigned     syndrome;
    flip.ram  = ram;
    flip.way  = 0;
    flip.word = loc;
    if (ecc_kind_of(ram) == ECC_KIND_EM) begin
      flip.way  = loc & 7;
      flip.word = (loc >> 7) & 'h1FF;
    end else if (ecc_kind_of(ram) == ECC_KIND_FLOW) begin
      flip.word = loc / ECC_FLOW_PER_WORD;
      offset    = (loc % ECC_FLOW_PER_WORD) * code_w;
    end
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
    tb_note($sformatf("RAM %0d entry 0x%0h: %0d flip(s) at bits %0d %0d, syndrome 0x%03h", ram,
                      loc, flips, flip.bit_a, flip.bit_b, syndrome));
    mi_dpi_ecc_inject(ram, loc, flips, syndrome, raw[31:0], raw[63:32]);
    flip.bit_a += offset;
    if (flip.bit_b >= 0) flip.bit_b += offset;
    ecc_flips.push_back(flip);
    while (ecc_flips.size() > 0 && !stop_request) @(tick);
    ecc_rams_hit.push_back(ram);
  endtask

  // Exact-match entry of key 10.9.0.k, as the stage tables placed it
  function int ecc_em_index(int stage, int k);
    int index = mi_dpi_em_locate(stage, 0, 0, 0, 32'h0A09_0000 + k);
    if (index < 0) begin
      tb_error($sformatf("stage %0d holds no entry of key %0d", stage, k));
    end
    return index;
  endfunction

  task ecc_inject_em(int stage, int k, int flips);
    int index = ecc_em_index(stage, k);
    if (index >= 0) begin
      ecc_inject(ecc_ram_em(stage, index >> 16), index & 'hFFFF, flips);
    end
  endtask

  // --------------------------------------------------------------------------
  // Checks
  // --------------------------------------------------------------------------

  // Every log register, ECC_UNCORR and IRQ_STATUS against the model
  task ecc_check_logs(string when);
    bit [31:0] value;
    for (int ram = 0; ram < ECC_RAMS; ram++) begin
      for (int offset = 0; offset < 16; offset += 4) begin
        reg_read(REG_ECC_LOG + 16'(16 * ram + offset), value);
      end
    end
    reg_read(REG_ECC_UNCORR, value);
    reg_read(REG_IRQ_STATUS, value);
    tb_note($sformatf("ECC logs checked %s", when));
  endtask

  // A RAM the test corrupted whose log the model leaves empty tests nothing
  function void ecc_require_events();
    foreach (ecc_rams_hit[i]) begin
      int unsigned corrected;
      int unsigned uncorrected;
      int          ram = ecc_rams_hit[i];
      void'(mi_dpi_reg_read(32'(REG_ECC_LOG) + 32'(16 * ram), corrected));
      void'(mi_dpi_reg_read(32'(REG_ECC_LOG) + 32'(16 * ram + 4), uncorrected));
      if (corrected + uncorrected == 0) begin
        tb_error($sformatf("RAM %0d was corrupted but no read of it was expected", ram));
      end else begin
        $display("MEASURE ecc_ram=%0d corrected=%0d uncorrected=%0d", ram, corrected,
                 uncorrected);
      end
    end
    ecc_rams_hit.delete();
  endfunction

  // Entry read through indirect access: status always, data unless the
  // entry may still hold an uncorrectable error, whose data is unspecified
  task ecc_read_entry(int table_code, int stage, int index, int words, bit check_data);
    bit [31:0] value;
    tb_prog_clear();
    tb_prog_table_read(table_code, stage, index);
    send_program();
    reg_read(REG_TBL_STATUS, value, 1'b1, 32'h1E);
    for (int w = 0; w < words; w++) begin
      reg_read(REG_TBL_RDATA + 16'(4 * w), value, check_data);
    end
  endtask

  // Rewrites a flow record with the data read from it, which clears its
  // check bits
  task ecc_rewrite_record(int index, bit check_data);
    int unsigned words[17];
    bit [31:0]   value;
    foreach (words[k]) words[k] = 0;
    ecc_read_entry(5, 0, index, 2, check_data);
    for (int w = 0; w < 2; w++) begin
      reg_read(REG_TBL_RDATA + 16'(4 * w), value, check_data);
      words[w] = value;
    end
    tb_prog_clear();
    tb_prog_table_write(5, 0, index, words, 2);
    send_program();
  endtask

  // Two valid flow records in different RAM words
  function void ecc_pick_records(output int first, output int second);
    first  = mi_dpi_fw_valid(0);
    second = -1;
    for (int n = 1; first >= 0; n++) begin
      int index = mi_dpi_fw_valid(n);
      if (index < 0) break;
      if (index / ECC_FLOW_PER_WORD != first / ECC_FLOW_PER_WORD) begin
        second = index;
        break;
      end
    end
    if (first < 0 || second < 0) begin
      tb_error("fewer than two flow records in use");
    end
  endfunction

  // --------------------------------------------------------------------------
  // Errors under frames
  // --------------------------------------------------------------------------
  // Single and double-bit errors on entries that paced frames use, in every
  // table type. Lookup errors stay until the entry is rewritten, and a frame
  // that writes a stateful register or a flow record clears its error.
  task test_ecc_frames();
    int third;
    int record_single;
    int record_double;
    int pace;
    standard_setup("reports");
    load_stage_tables();
    configure_reports();
    third = frame_count / 3;
    if (!$value$plusargs("ECC_PACE=%d", pace)) pace = ECC_PACE_DEFAULT;

    // Clean pass, which also fills the flow records
    send_frames(0, third, pace);
    wait_quiet();
    ecc_check_logs("before injection");

    // Single-bit errors: stage 0 everywhere, stage 2 on one exact-match key
    ecc_inject_em(0, 0, 1);
    ecc_inject(ecc_ram_tcm(0), 0, 1);
    ecc_inject(ecc_ram_act(0), 1, 1);
    for (int index = 0; index < 4; index++) ecc_inject(ecc_ram_sal(0), index, 1);
    ecc_inject_em(2, 2, 1);

    // Double-bit errors: a miss, a ternary miss, programs that do nothing and
    // raw stateful values
    ecc_inject_em(1, 1, 2);
    ecc_inject(ecc_ram_tcm(1), 1, 2);
    ecc_inject(ecc_ram_act(1), 2, 2);
    ecc_inject(ecc_ram_act(2), 3, 2);
    for (int index = 0; index < 4; index++) ecc_inject(ecc_ram_sal(3), index, 2);
    ecc_inject_em(4, 3, 2);

    // Flow records: one of each
    ecc_pick_records(record_single, record_double);
    if (record_single >= 0 && record_double >= 0) begin
      ecc_inject(ECC_RAM_FLOW, record_single, 1);
      ecc_inject(ECC_RAM_FLOW, record_double, 2);
    end

    send_frames(third, third, pace);
    wait_quiet();
    ecc_check_logs("after frames on bad entries");
    ecc_require_events();

    // State through indirect access
    for (int index = 0; index < 4; index++) begin
      ecc_read_entry(4, 0, index, 2, 1'b1);
      ecc_read_entry(4, 3, index, 2, 1'b1);
    end
    ecc_read_entry(0, 0, ecc_em_index(0, 0), 9, 1'b1);
    ecc_read_entry(0, 2, ecc_em_index(2, 2), 9, 1'b1);
    ecc_read_entry(2, 0, 0, 5, 1'b1);
    ecc_read_entry(3, 0, 1, 17, 1'b1);
    ecc_read_entry(0, 1, ecc_em_index(1, 1), 9, 1'b0);
    ecc_read_entry(2, 1, 1, 5, 1'b0);
    ecc_read_entry(3, 1, 2, 17, 1'b0);
    if (record_single >= 0 && record_double >= 0) begin
      ecc_rewrite_record(record_single, 1'b1);
      ecc_read_entry(5, 0, record_double, 2, 1'b0);
    end
    ecc_check_logs("after indirect reads");

    // Rewritten tables, cleared counts, back-to-back frames
    reg_write(REG_COUNTER_CLEAR, 32'h1);
    reg_write(REG_IRQ_STATUS, 32'h3F);
    reg_write(REG_ECC_UNCORR, 32'h7FFF_FFFF);
    load_stage_tables();
    if (record_single >= 0 && record_double >= 0) begin
      ecc_rewrite_record(record_double, 1'b0);
    end
    if (mi_dpi_ecc_faults() != 0) begin
      tb_error($sformatf("%0d corrupted words left after the rewrite", mi_dpi_ecc_faults()));
    end
    ecc_check_logs("after rewrite");
    env.mac.ready_pct = 70;
    send_frames(2 * third, frame_count - 2 * third);
    wait_quiet();
    env.mac.ready_pct = 100;
    ecc_check_logs("at the end");
    check_stage_counters = 1'b1;
    finish();
  endtask

  // --------------------------------------------------------------------------
  // Scrub
  // --------------------------------------------------------------------------
  // The walk starts at stage 0 after reset. Errors placed in the stage 0
  // lookup tables are met while no frame runs, so each is logged once by
  // the scrub. Frames then run back to back on stateful registers 0 to 3 of
  // every stage while the walk crosses stage 0's registers 0 to 7, and a
  // single and a double-bit error wait at registers 5 and 6.
  task test_ecc_scrub();
    int     em_single;
    int     em_double;
    longint enabled;
    longint lead;
    longint tail;
    longint sal_start;
    int     rounds;
    standard_setup("reports");
    load_stage_tables();
    configure_reports();
    if (!$value$plusargs("SCRUB_LEAD=%d", lead)) lead = 300;
    if (!$value$plusargs("SCRUB_TAIL=%d", tail)) tail = 1024;
    sal_start = longint'(ECC_SLOTS_TO_SAL) * longint'(ECC_SCRUB_SPACING);

    em_single = ecc_em_index(0, 0);
    em_double = ecc_em_index(0, 2);
    ecc_inject_em(0, 0, 1);
    ecc_inject_em(0, 2, 2);
    ecc_inject(ecc_ram_tcm(0), 1, 1);
    ecc_inject(ecc_ram_act(0), 3, 2);
    ecc_inject(ecc_ram_sal(0), 5, 1);
    ecc_inject(ecc_ram_sal(0), 6, 2);

    reg_write(REG_SCRUB_INTERVAL, 32'(ECC_SCRUB_SPACING));
    reg_write(REG_CTRL, 32'h7);
    enabled = cycle;
    ecc_idle_until(enabled + sal_start - lead);

    // The lookup tables of stage 0 have had their pass, with no frame. The
    // walk goes up the addresses, which decides the last logged error.
    if (em_double < em_single) begin
      ecc_scrub_em(em_double);
      ecc_scrub_em(em_single);
    end else begin
      ecc_scrub_em(em_single);
      ecc_scrub_em(em_double);
    end
    mi_dpi_ecc_scrub(ecc_ram_tcm(0), 1, 1);
    mi_dpi_ecc_scrub(ecc_ram_act(0), 3, 3);

    // Back-to-back frames across the scrub of the stateful registers
    $display("MEASURE scrub_frames_start=%0d cycles after enable, stateful walk due at %0d",
             cycle - enabled, sal_start);
    rounds = 0;
    while (cycle - enabled < sal_start + tail && !stop_request) begin
      send_frames(0, frame_count);
      rounds++;
      while (env.tm.queue.size() > 16 && !stop_request) @(tick);
    end
    wait_quiet();
    $display("MEASURE scrub_frames_end=%0d cycles after enable, rounds=%0d", cycle - enabled,
             rounds);
    ecc_idle_until(enabled + sal_start + longint'(16 * ECC_SCRUB_SPACING) + tail);
    mi_dpi_ecc_scrub(ecc_ram_sal(0), 5, 5);
    mi_dpi_ecc_scrub(ecc_ram_sal(0), 6, 6);

    // State and logs
    for (int index = 0; index < 8; index++) begin
      ecc_read_entry(4, 0, index, 2, index != 6);
    end
    for (int stage = 1; stage < 6; stage++) begin
      for (int index = 0; index < 4; index++) begin
        ecc_read_entry(4, stage, index, 2, 1'b1);
      end
    end
    ecc_read_entry(0, 0, em_single, 9, 1'b1);
    ecc_read_entry(0, 0, em_double, 9, 1'b0);
    ecc_read_entry(2, 0, 1, 5, 1'b1);
    ecc_read_entry(3, 0, 3, 17, 1'b0);
    ecc_check_logs("after the scrub of the stateful registers");
    ecc_require_events();
    reg_write(REG_CTRL, 32'h3);
    check_stage_counters = 1'b1;
    finish();
  endtask

  function void ecc_scrub_em(int index);
    mi_dpi_ecc_scrub(ecc_ram_em(0, index >> 16), index & 'hFFFF, index & 'hFFFF);
  endfunction

  // Waits for a cycle while keeping the register interface busy for the
  // watchdog
  task ecc_idle_until(longint target);
    bit [31:0] value;
    while (cycle < target - 200 && !stop_request) begin
      reg_read(REG_ID, value);
      wait_cycles(100);
    end
    wait_until_cycle(target);
  endtask
