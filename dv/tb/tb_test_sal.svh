// ============================================================================
// tb_test_sal.svh : stateful ALU output past the containers
// ============================================================================
// Included in the body of class tb_test.

  localparam int SAL_PROGRAM = 4;
  localparam int SAL_INDEX_WORD = 65;
  localparam int SAL_OUT_PAST = 40;
  localparam bit [31:0] WATCH_DATA0 = 32'hF00;
  localparam bit [31:0] WATCH_DATA1 = 32'h900;

  // ==========================================================================
  // Stateful ALU output past the container count
  // ==========================================================================
  // Every frame adds one to the register of its queue and writes the new
  // value to one container, which is also the User container and the only
  // flow hash word. Phase 0 names a container past the count of the build,
  // phase 1 the last container that exists.
  task sal_range_program(int out_cont);
    int unsigned ops [16];
    int unsigned data[ 4];
    tb_prog_clear();
    tb_prog_stage_enable(0, 1);
    foreach (ops[k]) ops[k] = 0;
    ops[0] = tb_prog_op(9, 0, tb_prog_opnd(1, 0), tb_prog_opnd(1, 1), 0);
    tb_prog_program(0, SAL_PROGRAM, ops, 1, 0);
    tb_prog_sal_ctrl(0, SAL_INDEX_WORD, out_cont, 1, 0, 0);
    tb_prog_sal_instr(0, 0, tb_prog_sal_word(0, 0, tb_prog_opnd(2, 1), 2, 2, 0, 0, 0, 1));
    data = '{WATCH_DATA0, WATCH_DATA1, 0, 0};
    tb_prog_stage_default(0, SAL_PROGRAM, data);
    send_program();
    reg_write(REG_TMD_USER_CONT, 32'(out_cont));
    reg_write(REG_FW_HASH_SEL, 32'h8000_0000 | 32'(out_cont));
  endtask

  task test_sal_range();
    int first[2];
    standard_setup("sal_range");
    configure_watch(32'hFFFF_FFFF, 255);
    for (int sel = 1; sel < 12; sel++) reg_write(REG_FW_HASH_SEL + 16'(4 * sel), 32'h0);
    first[0] = int'(tb_meta(-1, "phase0_first", 0));
    first[1] = int'(tb_meta(-1, "phase1_first", longint'(frame_count)));

    sal_range_program(mi_pkg::NUM_CONT < 64 ? SAL_OUT_PAST : mi_pkg::NUM_CONT - 1);
    send_frames(first[0], first[1] - first[0]);
    wait_quiet();
    sal_range_program(mi_pkg::NUM_CONT - 1);
    send_frames(first[1], frame_count - first[1]);
    finish();
  endtask
