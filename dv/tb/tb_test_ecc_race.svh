// ============================================================================
// tb_test_ecc_race.svh : bit flips meeting table writes and frame reads
// ============================================================================

  localparam int ECC_RACE_STAGE = 0;
  localparam int ECC_RACE_WORD = 7;
  localparam int ECC_RACE_LEAD = 120;
  localparam int ECC_RACE_DRAIN = 400;

  int unsigned ecc_race_data;

  // Flip pattern of one or two bits of entry loc, as ecc_inject draws it
  function ecc_flip_t ecc_race_flip(int ram, int loc, int flips, output int unsigned syndrome,
                                    output longint unsigned raw);
    ecc_flip_t flip;
    int        code_w = ecc_code_width(ram);
    int        data_w = ecc_data_width(ram);
    flip.ram   = ram;
    flip.way   = 0;
    flip.word  = loc;
    raw        = 0;
    if (ecc_kind_of(ram) == ECC_KIND_EM) begin
      flip.way  = loc & 7;
      flip.word = (loc >> 7) & 'h1FF;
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
    return flip;
  endfunction

  // --------------------------------------------------------------------------
  // Flip against a table write
  // --------------------------------------------------------------------------
  // Writes the stateful word with new data by a table command and, when
  // flips is nonzero, flips bits of it strike cycles after the command was
  // performed. The flip lands in the model only when the write stored the
  // word before it. Returns the cycle after the command in which the RAM
  // took the word.
  task ecc_race_write(int flips, int strike, output int stored);
    tb_axil_req      command;
    ecc_flip_t       flip;
    int unsigned     syndrome;
    longint unsigned raw;
    int              ram = ecc_ram_sal(ECC_RACE_STAGE);
    ecc_race_data++;
    reg_write(REG_TBL_INDEX, 32'(ECC_RACE_WORD));
    reg_write(REG_TBL_WDATA, 32'h600D_0000 + ecc_race_data);
    reg_write(REG_TBL_WDATA + 16'd4, 32'h0F0F_0000 + ecc_race_data);
    wait_quiet(8);
    ecc_watch_arm(ECC_RACE_STAGE, ECC_RACE_WORD);
    @(tick);
    command = env.axil.write(REG_TBL_CMD, 32'h1 | (32'(TABLE_SAL) << 4) |
                             (32'(ECC_RACE_STAGE) << 8));
    while (!command.aw_done || !command.w_done) @(tick);
    if (flips > 0) begin
      flip = ecc_race_flip(ram, ECC_RACE_WORD, flips, syndrome, raw);
      wait_until_cycle(command.perform_cycle + longint'(strike));
      ecc_flips.push_back(flip);
      @(tick);
    end
    wait_req(command);
    poll_status(REG_TBL_STATUS, TBL_STATUS_BUSY, "TBL_STATUS.busy");
    ecc_watch_on = 1'b0;
    stored = int'(ecc_watch_change - command.perform_cycle);
    if (flips > 0) begin
      bit kept = strike >= stored;
      tb_note($sformatf("ecc_race: %0d flip(s) at bits %0d %0d, %0d cycles after the command, %s",
                        flips, flip.bit_a, flip.bit_b, strike, kept ? "kept" : "overwritten"));
      if (kept) begin
        mi_dpi_ecc_inject(ram, ECC_RACE_WORD, flips, syndrome, raw[31:0], raw[63:32]);
        ecc_rams_hit.push_back(ram);
      end
    end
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
