// ============================================================================
// tb_test_shim.svh : telemetry block of the shim and telemetry header
// ============================================================================
// Included in the body of class tb_test.

  // ==========================================================================
  // Reduced parse program around the telemetry block
  // ==========================================================================
  // The reduced program parses the shim at entry 13 and the telemetry header
  // at entry 14, and leaves entry 15 free. Entry 2 takes any Ethernet type
  // to accept. Each test rewrites these entries in the inactive bank and
  // switches to it.
  localparam int BLOCK_ETH_ANY_ENTRY = 2;
  localparam int BLOCK_SHIM_ENTRY = 13;
  localparam int BLOCK_TEL_ENTRY = 14;
  localparam int BLOCK_FREE_ENTRY = 15;
  localparam bit [7:0] BLOCK_ETH_STATE = 8'd1;
  localparam bit [7:0] BLOCK_SHIM_STATE = 8'd15;
  localparam bit [7:0] BLOCK_TEL_STATE = 8'd16;
  localparam bit [7:0] BLOCK_EXTRA_STATE = 8'd17;
  localparam int BLOCK_SHIM_INST = 4;
  localparam int BLOCK_TEL_INST = 5;
  localparam int BLOCK_SPARE_INST = 7;
  localparam int BLOCK_CLASS_OTHER = 0;
  localparam int BLOCK_CLASS_SHIM = 5;
  localparam int BLOCK_CLASS_TEL = 6;
  localparam bit [31:0] BLOCK_LOCAL_TYPE = 32'h88B5_0000;

  // Graph entry fields as the Datasheet, section 14.10, lays them out
  function automatic bit [31:0] block_next(bit [7:0] state, int inst_num, int hclass);
    return (32'(hclass) << 28) | (32'(inst_num) << 24) | 32'(state);
  endfunction

  task block_entry(bit [15:0] bank_base, int entry, bit [7:0] state, bit [31:0] key,
                   bit [31:0] mask, bit [31:0] next, int length);
    bit [15:0] addr = bank_base + 16'(entry) * PG_STRIDE;
    reg_write(addr + 16'h00, key);
    reg_write(addr + 16'h04, 32'h8000_0000 | 32'(state));
    reg_write(addr + 16'h08, mask);
    reg_write(addr + 16'h0C, 32'h0000_00FF);
    reg_write(addr + PG_NEXT, next);
    reg_write(addr + 16'h14, 32'(length));
  endtask

  // Loads the reduced program into the inactive bank and returns its base,
  // after checking that the entries the tests rewrite are where expected
  task block_base(string what, output bit [15:0] bank_base);
    bit [31:0] status;
    bit [31:0] next;
    reg_read(REG_STATUS, status);
    tb_prog_clear();
    tb_prog_default_parse(status[STATUS_ACTIVE_BANK] ? 0 : 1, shim_port, dscp_value, dscp_mask);
    send_program();
    bank_base = REG_BANK_BASE + (status[STATUS_ACTIVE_BANK] ? 16'h0000 : 16'h1000);
    reg_read(bank_base + 16'(BLOCK_SHIM_ENTRY) * PG_STRIDE + PG_NEXT, next);
    if (next != block_next(BLOCK_TEL_STATE, BLOCK_SHIM_INST, BLOCK_CLASS_SHIM)) begin
      tb_error($sformatf("%s: entry %0d is not the shim (0x%08h)", what, BLOCK_SHIM_ENTRY, next));
    end
    reg_read(bank_base + 16'(BLOCK_TEL_ENTRY) * PG_STRIDE + PG_NEXT, next);
    if (next != block_next(8'd0, BLOCK_TEL_INST, BLOCK_CLASS_TEL)) begin
      tb_error($sformatf("%s: entry %0d is not the telemetry header (0x%08h)", what,
                         BLOCK_TEL_ENTRY, next));
    end
    reg_read(bank_base + 16'(BLOCK_ETH_ANY_ENTRY) * PG_STRIDE + PG_NEXT, next);
    if (next != 32'h0) begin
      tb_error($sformatf("%s: entry %0d is not Ethernet to accept (0x%08h)", what,
                         BLOCK_ETH_ANY_ENTRY, next));
    end
  endtask

  task block_switch();
    reg_write(REG_BANK_SWITCH, 32'h1);
    poll_status(REG_STATUS, STATUS_SWITCH_PENDING, "STATUS.switch_pending");
  endtask

  // The shim of shim_len bytes goes to shim_next, the telemetry header of
  // tel_len bytes to tel_next, and entry 15 parses one header from
  // BLOCK_EXTRA_STATE
  task block_program(int shim_len, bit [31:0] shim_next, bit [31:0] tel_next,
                     bit [31:0] extra_next = 32'h0, int extra_len = 4, int tel_len = 8);
    bit [15:0] bank_base;
    if (mi_pkg::PG_ENTRIES != BLOCK_FREE_ENTRY + 1) begin
      tb_error("the test is written for the reduced parse program");
      return;
    end
    block_base("block_program", bank_base);
    block_entry(bank_base, BLOCK_SHIM_ENTRY, BLOCK_SHIM_STATE, 32'h0, 32'h0, shim_next, shim_len);
    block_entry(bank_base, BLOCK_TEL_ENTRY, BLOCK_TEL_STATE, 32'h0, 32'h0, tel_next, tel_len);
    block_entry(bank_base, BLOCK_FREE_ENTRY, BLOCK_EXTRA_STATE, 32'h0, 32'h0, extra_next,
                extra_len);
    block_switch();
  endtask

  // ==========================================================================
  // Shim or telemetry header instance reused by a later header
  // ==========================================================================
  // The telemetry header goes on to one more 4-byte header of class other,
  // recorded in the instance of the telemetry header in phase 0 and of the
  // shim in phase 1. The block stays where the parse found it.
  task test_shim_reuse();
    int first[2];
    standard_setup("shim_reuse");
    first[0] = int'(tb_meta(-1, "phase0_first", 0));
    first[1] = int'(tb_meta(-1, "phase1_first", longint'(frame_count)));

    for (int phase = 0; phase < 2 && !stop_request; phase++) begin
      block_program(4, block_next(BLOCK_TEL_STATE, BLOCK_SHIM_INST, BLOCK_CLASS_SHIM),
                    block_next(BLOCK_EXTRA_STATE, BLOCK_TEL_INST, BLOCK_CLASS_TEL),
                    block_next(8'd0, phase == 0 ? BLOCK_TEL_INST : BLOCK_SHIM_INST,
                               BLOCK_CLASS_OTHER));
      send_frames(first[phase], (phase == 0 ? first[1] : frame_count) - first[phase]);
      wait_quiet();
      check_counters();
    end
    finish();
  endtask

  // ==========================================================================
  // Shim parsed at 4 and 8 bytes
  // ==========================================================================
  // Every frame goes through each program in turn. Some frames carry a shim
  // word and one other word in front of their telemetry block.
  //   0  the reduced program, shim of 4 bytes
  //   1  shim of 8 bytes, so no block
  //   2  shim of 8 bytes, then a shim of 4 bytes in a spare instance and the
  //      telemetry header, which are the block
  //   3  shim of 4 bytes, a header of no bytes in a spare instance, then the
  //      telemetry header, which starts 4 bytes behind the shim but is not
  //      the next recorded header, so no block
  //   4  shim of 4 bytes and a telemetry header parsed at 4 bytes, too short
  //      for a block
  localparam int SHIM_LENGTH_PHASES = 5;

  task shim_length_program(int phase);
    bit [31:0] to_tel = block_next(BLOCK_TEL_STATE, BLOCK_SHIM_INST, BLOCK_CLASS_SHIM);
    bit [31:0] to_extra = block_next(BLOCK_EXTRA_STATE, BLOCK_SHIM_INST, BLOCK_CLASS_SHIM);
    bit [31:0] tel_accept = block_next(8'd0, BLOCK_TEL_INST, BLOCK_CLASS_TEL);
    case (phase)
      0: block_program(4, to_tel, tel_accept);
      1: block_program(8, to_tel, tel_accept);
      2:
      block_program(8, to_extra, tel_accept,
                    block_next(BLOCK_TEL_STATE, BLOCK_SPARE_INST, BLOCK_CLASS_SHIM));
      3:
      block_program(4, to_extra, tel_accept,
                    block_next(BLOCK_TEL_STATE, BLOCK_SPARE_INST, BLOCK_CLASS_OTHER), 0);
      default: block_program(4, to_tel, tel_accept, 32'h0, 4, 4);
    endcase
  endtask

  task test_shim_length();
    standard_setup("shim_length");
    for (int phase = 0; phase < SHIM_LENGTH_PHASES && !stop_request; phase++) begin
      shim_length_program(phase);
      send_frames(0, frame_count);
      wait_quiet();
      check_counters();
    end
    finish();
  endtask

  // ==========================================================================
  // Shim behind a header that is not IP
  // ==========================================================================
  // Entry 2 takes the local Ethernet type to the shim, and entry 15 takes
  // the place of entry 2. Frames of more than two beats have no known
  // header-path length and take the MTU case.
  task test_shim_unknown();
    bit [15:0] bank_base;
    standard_setup("shim_unknown");
    if (mi_pkg::PG_ENTRIES != BLOCK_FREE_ENTRY + 1) begin
      tb_error("shim_unknown: the test is written for the reduced parse program");
      return;
    end
    block_base("shim_unknown", bank_base);
    block_entry(bank_base, BLOCK_ETH_ANY_ENTRY, BLOCK_ETH_STATE, BLOCK_LOCAL_TYPE, 32'hFFFF_0000,
                block_next(BLOCK_SHIM_STATE, 0, BLOCK_CLASS_OTHER), 14);
    block_entry(bank_base, BLOCK_FREE_ENTRY, BLOCK_ETH_STATE, 32'h0, 32'h0,
                block_next(8'd0, 0, BLOCK_CLASS_OTHER), 14);
    block_switch();
    send_frames(0, frame_count);
    finish();
  endtask
