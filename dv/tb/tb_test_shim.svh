// ============================================================================
// tb_test_shim.svh : telemetry block found in the header instances
// ============================================================================
// Included in the body of class tb_test.

  // ==========================================================================
  // Shim or telemetry header instance reused by a later header
  // ==========================================================================
  // The reduced program ends at the telemetry header. Here its entry goes
  // on to one more 4-byte header of class other, recorded in the instance
  // of the telemetry header in phase 0 and of the shim in phase 1.
  localparam int REUSE_TEL_ENTRY = 14;
  localparam int REUSE_NEW_ENTRY = 15;
  localparam bit [7:0] REUSE_STATE = 8'd17;
  localparam int REUSE_SHIM_INST = 4;
  localparam int REUSE_TEL_INST = 5;
  localparam int REUSE_CLASS_TEL = 6;

  task reuse_program(int reuse_inst);
    bit [31:0] status;
    bit [15:0] bank_base;
    bit [15:0] tel_entry;
    bit [15:0] new_entry;
    reg_read(REG_STATUS, status);
    tb_prog_clear();
    tb_prog_default_parse(status[STATUS_ACTIVE_BANK] ? 0 : 1, shim_port, dscp_value, dscp_mask);
    send_program();
    bank_base = REG_BANK_BASE + (status[STATUS_ACTIVE_BANK] ? 16'h0000 : 16'h1000);
    tel_entry = bank_base + 16'(REUSE_TEL_ENTRY) * PG_STRIDE;
    new_entry = bank_base + 16'(REUSE_NEW_ENTRY) * PG_STRIDE;
    reg_read(tel_entry + PG_NEXT, status);
    if (status[30:28] != 3'(REUSE_CLASS_TEL) || status[27:24] != 4'(REUSE_TEL_INST)) begin
      tb_error($sformatf("shim_reuse: entry %0d is not the telemetry header (0x%08h)",
                         REUSE_TEL_ENTRY, status));
    end
    reg_write(tel_entry + PG_NEXT, (32'(REUSE_CLASS_TEL) << 28) | (32'(REUSE_TEL_INST) << 24) |
              32'(REUSE_STATE));
    reg_write(new_entry + 16'h00, 32'h0);
    reg_write(new_entry + 16'h04, 32'h8000_0000 | 32'(REUSE_STATE));
    reg_write(new_entry + 16'h08, 32'h0);
    reg_write(new_entry + 16'h0C, 32'h0000_00FF);
    reg_write(new_entry + PG_NEXT, 32'(reuse_inst) << 24);
    reg_write(new_entry + 16'h14, 32'h0000_0004);
    reg_write(REG_BANK_SWITCH, 32'h1);
    poll_status(REG_STATUS, STATUS_SWITCH_PENDING, "STATUS.switch_pending");
  endtask

  task test_shim_reuse();
    int first[2];
    if (mi_pkg::PG_ENTRIES != REUSE_NEW_ENTRY + 1) begin
      tb_error("shim_reuse: the test is written for the reduced parse program");
      return;
    end
    standard_setup("shim_reuse");
    first[0] = int'(tb_meta(-1, "phase0_first", 0));
    first[1] = int'(tb_meta(-1, "phase1_first", longint'(frame_count)));

    reuse_program(REUSE_TEL_INST);
    send_frames(first[0], first[1] - first[0]);
    wait_quiet();
    reuse_program(REUSE_SHIM_INST);
    send_frames(first[1], frame_count - first[1]);
    finish();
  endtask
