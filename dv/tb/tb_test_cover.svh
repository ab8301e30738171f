// ============================================================================
// tb_test_cover.svh : stage programs for the lookup and ALU cover points
// ============================================================================

  // ==========================================================================
  // Program
  // ==========================================================================
  // Stage 0 places one key in every exact-match bank and way, has two
  // overlapping ternary entries and runs every operation code under every
  // predicate kind. Stage 1 picks one of the eight stateful ALU instructions
  // from the queue ID, on register 0 for every frame, so the frame spacing
  // sets the forwarding distance. Stage 2 runs on the predicate stage 1 left.

  localparam int COVER_KEY_BASE = 32'h0A09_0100;
  localparam int COVER_ZERO_WORD = 127;
  localparam int COVER_FREE_CONT = 45;

  task test_stage_ops();
    tb_axil_req req;
    standard_setup("stage_ops");
    load_cover_stages();
    env.tm.gap_in_pct  = 10;
    env.tm.gap_out_pct = 25;
    env.tm.gap_max     = 6;
    env.mac.ready_pct  = 70;
    send_frames(0, frame_count);
    wait_quiet();
    check_stage_counters = 1'b1;
    finish();

    // Reset with nothing in the header path, and a read in its first cycle
    env.request_reset(4);
    wait_last_reset_cycle();
    req = env.axil.read(REG_ID);
    wait_reset_done();
    check_first_access(req);
    wait_until_sweep_end();
  endtask

  task load_cover_stages();
    int unsigned em_sel  [ 4];
    int unsigned em_mask [ 4];
    int unsigned tcm_sel [ 4];
    int unsigned tcm_mask[ 4];
    int unsigned data    [ 4];
    int unsigned key     [ 4];
    int unsigned value   [ 4];
    int unsigned ops     [16];
    int unsigned words   [17];
    tb_prog_clear();
    tb_prog_em_clear();

    // Stage 0: exact match on the IPv4 destination, ternary on the queue ID
    em_sel   = '{10, COVER_ZERO_WORD, COVER_ZERO_WORD, COVER_ZERO_WORD};
    em_mask  = '{0, 0, 0, 32'hFFFF_FFFF};
    tcm_sel  = '{65, COVER_ZERO_WORD, COVER_ZERO_WORD, COVER_ZERO_WORD};
    tcm_mask = '{0, 0, 0, 32'h3F};
    tb_prog_stage_enable(0, 1);
    tb_prog_stage_keys(0, em_sel, em_mask, tcm_sel, tcm_mask);
    for (int bank = 0; bank < 2; bank++) begin
      for (int way = 0; way < 5; way++) begin
        int row;
        key = '{0, 0, 0, COVER_KEY_BASE + 5 * bank + way};
        row = tb_prog_em_row(bank, key);
        foreach (words[w]) words[w] = 0;
        for (int w = 0; w < 4; w++) words[w] = key[w];
        words[4] = 32'h100 + 32'(5 * bank + way);
        words[5] = 32'h3;
        words[8] = 32'h8000_0000 | 32'd1;
        tb_prog_table_write(0, 0, (bank << 16) | (row << 7) | way, words, 9);
      end
    end

    // Queue 5 hits both ternary entries, queues 4, 6 and 7 only the second
    value = '{0, 0, 0, 5};
    data  = '{32'h200, 32'h2, 0, 0};
    tb_prog_tcam(0, 0, value, tcm_mask, 1, 2, data);
    value = '{0, 0, 0, 4};
    tcm_mask = '{0, 0, 0, 32'h3C};
    data  = '{32'h300, 32'h1, 0, 0};
    tb_prog_tcam(0, 1, value, tcm_mask, 1, 2, data);
    data = '{32'h55, 32'h4, 0, 0};
    tb_prog_stage_default(0, 3, data);

    // Every code, always or on a hit, with held operations of each kind
    for (int number = 1; number <= 3; number++) begin
      int pred_run  = (number == 3) ? 2 : 1;
      int pred_held = (number == 3) ? 1 : 2;
      foreach (ops[k]) ops[k] = 0;
      ops[1]  = tb_prog_op(1, COVER_FREE_CONT, 0, tb_prog_opnd(1, 0), pred_run);
      ops[2]  = tb_prog_op(2, COVER_FREE_CONT + 1, tb_prog_opnd(0, 10), 0, 0);
      ops[3]  = tb_prog_op(3, COVER_FREE_CONT + 2, tb_prog_opnd(0, 67), tb_prog_opnd(1, 1),
                           pred_run);
      ops[4]  = tb_prog_op(4, COVER_FREE_CONT + 3, tb_prog_opnd(0, 66), tb_prog_opnd(2, 9), 0);
      ops[5]  = tb_prog_op(5, COVER_FREE_CONT + 4, tb_prog_opnd(0, 67), tb_prog_opnd(1, 1), 0);
      ops[6]  = tb_prog_op(6, COVER_FREE_CONT + 5, tb_prog_opnd(0, 66), tb_prog_opnd(2, 3), 0);
      ops[7]  = tb_prog_op(7, COVER_FREE_CONT + 6, tb_prog_opnd(0, 66), tb_prog_opnd(0, 67), 0);
      ops[8]  = tb_prog_op(8, COVER_FREE_CONT + 7, tb_prog_opnd(0, 66), tb_prog_opnd(0, 67), 0);
      ops[9]  = tb_prog_op(9, 0, tb_prog_opnd(2, 3), tb_prog_opnd(2, number), 0);
      ops[10] = tb_prog_op(10, COVER_FREE_CONT + 8, tb_prog_opnd(2, 1), tb_prog_opnd(2, 1), 0);
      ops[11] = tb_prog_op(15, COVER_FREE_CONT + 8, tb_prog_opnd(2, 1), tb_prog_opnd(2, 1), 0);
      ops[12] = tb_prog_op(1, COVER_FREE_CONT + 9, 0, tb_prog_opnd(2, 7), 3);
      ops[13] = tb_prog_op(1, COVER_FREE_CONT + 9, 0, tb_prog_opnd(2, 8), 8);
      ops[14] = tb_prog_op(1, COVER_FREE_CONT + 10, 0, tb_prog_opnd(2, 9), pred_held);
      tb_prog_program(0, number, ops, 0, 0);
    end

    // Stage 1: one ALU instruction per queue ID class, all on register 0
    tcm_mask = '{0, 0, 0, 32'h7};
    tb_prog_stage_enable(1, 1);
    tb_prog_stage_keys(1, em_sel, em_mask, tcm_sel, tcm_mask);
    tb_prog_sal_ctrl(1, COVER_ZERO_WORD, COVER_FREE_CONT + 11, 1, 0, 1);
    for (int number = 0; number < 8; number++) begin
      value = '{0, 0, 0, number};
      data  = '{0, 0, 0, 0};
      tb_prog_tcam(1, number, value, tcm_mask, 1, 8 + number, data);
      tb_prog_sal_instr(1, number, tb_prog_sal_word(tb_prog_opnd(2, 5), number,
                                                    tb_prog_opnd(2, 5), number % 7,
                                                    (number + 4) % 7, tb_prog_opnd(0, 67),
                                                    (number + 2) % 7, (number + 5) % 7,
                                                    number % 4));
      foreach (ops[k]) ops[k] = 0;
      tb_prog_program(1, 8 + number, ops, 1, number);
    end

    // Stage 2: writes held or run by the ALU predicate of stage 1
    tb_prog_stage_enable(2, 1);
    tb_prog_stage_keys(2, em_sel, em_mask, tcm_sel, tcm_mask);
    foreach (ops[k]) ops[k] = 0;
    ops[0] = tb_prog_op(3, COVER_FREE_CONT + 12, tb_prog_opnd(0, COVER_FREE_CONT + 11),
                        tb_prog_opnd(2, 1), 8);
    ops[1] = tb_prog_op(4, COVER_FREE_CONT + 13, tb_prog_opnd(0, COVER_FREE_CONT + 11),
                        tb_prog_opnd(2, 1), 9);
    tb_prog_program(2, 4, ops, 0, 0);
    data = '{0, 0, 0, 0};
    tb_prog_stage_default(2, 4, data);
    send_program();
  endtask
