// ============================================================================
// tb_test_rules.svh : register access rules and refused table commands
// ============================================================================
// Included in the body of class tb_test.

  localparam int RULES_RDATA_WORDS = 17;
  localparam bit [31:0] RULES_STATUS_DONE = 32'h02;
  localparam bit [31:0] RULES_STATUS_REFUSED = 32'h12;
  localparam bit [31:0] RULES_STATUS_BUSY = 32'h01;
  localparam bit [15:0] RULES_STAGE_DEFAULT_DATA = 16'h0034;
  localparam bit [15:0] RULES_SHIM_PORT = 16'h0904;
  localparam int RULES_HOLD_STATUS_BIT = 3;

  int rules_refused;
  int rules_accepted;

  // ==========================================================================
  // Table commands
  // ==========================================================================
  function bit [31:0] rules_command_word(int operation, int table_code, int stage);
    return 32'(operation) | (32'(table_code) << 4) | (32'(stage) << 8);
  endfunction

  function bit [31:0] rules_em_index(int bank, int row, int way);
    return (32'(bank) << 16) | (32'(row) << 7) | 32'(way);
  endfunction

  task rules_wdata(bit [31:0] tag);
    for (int w = 0; w < RULES_RDATA_WORDS; w++) begin
      reg_write(REG_TBL_WDATA + 16'(4 * w), tag ^ 32'(w * 'h0101));
    end
  endtask

  // One command from the indirect registers as they stand. A refused
  // command completes at once, so the first TBL_STATUS read after its write
  // response must already show the error. The model's TBL_STATUS is held
  // to the specification's outcome as well.
  task rules_command(int operation, int table_code, int stage, bit [31:0] index, bit refused);
    tb_axil_req req;
    bit [31:0]  value;
    bit [31:0]  expected = refused ? RULES_STATUS_REFUSED : RULES_STATUS_DONE;
    reg_write(REG_TBL_INDEX, index);
    reg_write(REG_TBL_CMD, rules_command_word(operation, table_code, stage));
    if (!refused) begin
      poll_status(REG_TBL_STATUS, TBL_STATUS_BUSY, "TBL_STATUS.busy");
    end
    req = env.axil.read(REG_TBL_STATUS);
    wait_req(req);
    if (req.model_data != expected) begin
      tb_error($sformatf("model TBL_STATUS 0x%02h after op %0d table %0d stage %0d index 0x%05h",
                         req.model_data, operation, table_code, stage, index));
    end
    if (refused) rules_refused++;
    else rules_accepted++;
    for (int w = 0; w < RULES_RDATA_WORDS; w++) begin
      reg_read(REG_TBL_RDATA + 16'(4 * w), value);
    end
  endtask

  // The entry every refused command could alias: index 0 of stage 0, or
  // way 1 of row 3 in exact-match bank 1
  task rules_fill_targets();
    for (int table_code = TABLE_EM; table_code <= TABLE_HYST; table_code++) begin
      bit [31:0] index = table_code == TABLE_EM ? rules_em_index(1, 3, 1) : 0;
      rules_wdata(32'h5A00_0000 | (32'(table_code) << 16));
      rules_command(1, table_code, 0, index, 1'b0);
      rules_command(0, table_code, 0, index, 1'b0);
    end
  endtask

  task rules_read_targets();
    for (int table_code = TABLE_EM; table_code <= TABLE_HYST; table_code++) begin
      rules_command(0, table_code, 0, table_code == TABLE_EM ? rules_em_index(1, 3, 1) : 0, 1'b0);
    end
  endtask

  // Index past the end of each table, aliasing its target when the upper
  // bits are dropped
  function bit [31:0] rules_index_past(int table_code);
    case (table_code)
      TABLE_TCAM, TABLE_RESULT: return 32'(mi_pkg::TCM_ENTRIES);
      TABLE_PROGRAM:            return 32'(mi_pkg::ACT_PROGS);
      TABLE_SAL:                return 32'(mi_pkg::SAL_WORDS);
      TABLE_FLOW:               return 32'(mi_pkg::FW_RECORDS);
      default:                  return 32'(mi_pkg::NUM_QUEUES);
    endcase
  endfunction

  // Commands that the specification refuses (section 10.1): another
  // operation, another table code, a stage beyond the last, and an index
  // beyond the table. Each is written over an entry with live data and
  // read back afterwards, so an access that was performed shows.
  task test_tbl_errors();
    env.open_captures(base);
    wait_reset_done();
    wait_sweep();
    rules_fill_targets();

    // Operations 2 and 3, whose bit 0 is that of a write
    rules_wdata(32'hBAD0_0000);
    for (int operation = 2; operation < 4; operation++) begin
      for (int table_code = TABLE_EM; table_code <= TABLE_HYST; table_code++) begin
        rules_command(operation, table_code, 0,
                      table_code == TABLE_EM ? rules_em_index(1, 3, 1) : 0, 1'b1);
      end
    end

    // Table codes 7 to 15, each written and read
    for (int table_code = 7; table_code < 16; table_code++) begin
      rules_command(1, table_code, 0, 0, 1'b1);
      rules_command(0, table_code, 0, 0, 1'b1);
    end

    // Stages beyond the last for codes 0 to 4, and codes 5 and 6, which
    // ignore the stage
    for (int stage = mi_pkg::NUM_STAGES; stage < 8; stage++) begin
      for (int table_code = TABLE_EM; table_code <= TABLE_SAL; table_code++) begin
        rules_command(1, table_code, stage,
                      table_code == TABLE_EM ? rules_em_index(1, 3, 1) : 0, 1'b1);
      end
    end
    rules_wdata(32'h0C00_0000);
    rules_command(1, TABLE_FLOW, 7, 1, 1'b0);
    rules_command(0, TABLE_FLOW, 5, 1, 1'b0);
    rules_command(1, TABLE_HYST, 7, 1, 1'b0);
    rules_command(0, TABLE_HYST, 3, 1, 1'b0);

    // Exact-match ways above 4, index bits 6:3, rows beyond the bank
    rules_wdata(32'hBAD1_0000);
    for (int way = 5; way < 8; way++) begin
      rules_command(1, TABLE_EM, 0, rules_em_index(1, 3, way), 1'b1);
      rules_command(0, TABLE_EM, 0, rules_em_index(1, 3, way), 1'b1);
    end
    for (int bit_index = 3; bit_index < 7; bit_index++) begin
      rules_command(1, TABLE_EM, 0, rules_em_index(1, 3, 1) | (32'h1 << bit_index), 1'b1);
      rules_command(0, TABLE_EM, 0, rules_em_index(1, 3, 1) | (32'h1 << bit_index), 1'b1);
    end
    if (mi_pkg::EM_ROWS < 512) begin
      rules_command(1, TABLE_EM, 0, rules_em_index(1, mi_pkg::EM_ROWS + 3, 1), 1'b1);
      rules_command(0, TABLE_EM, 0, rules_em_index(1, mi_pkg::EM_ROWS + 3, 1), 1'b1);
      rules_command(1, TABLE_EM, 0, rules_em_index(1, 511, 1), 1'b1);
    end

    // Indices beyond the other tables, and bit 16 of the index
    for (int table_code = TABLE_TCAM; table_code <= TABLE_HYST; table_code++) begin
      rules_command(1, table_code, 0, rules_index_past(table_code), 1'b1);
      rules_command(0, table_code, 0, rules_index_past(table_code), 1'b1);
      rules_command(1, table_code, 0, 32'h1_0000, 1'b1);
    end

    // A good write after a refused one clears the error, and TBL_RDATA
    // keeps the last read
    rules_wdata(32'h0D00_0000);
    rules_command(1, TABLE_SAL, 0, 2, 1'b0);

    rules_read_targets();
    $display("MEASURE tbl_errors refused=%0d accepted=%0d", rules_refused, rules_accepted);
    finish();
  endtask

  // ==========================================================================
  // Access rules
  // ==========================================================================
  // One access with the model's response held to the one the
  // specification gives. Every response is also compared with the model.
  task rules_touch(bit write, bit [15:0] addr, bit [31:0] data, bit [3:0] strb, bit [1:0] resp);
    tb_axil_req req = write ? env.axil.write(addr, data, strb) : env.axil.read(addr);
    wait_req(req);
    if (req.model_resp != resp || (!write && resp != RESP_OKAY && req.model_data != 0)) begin
      tb_error($sformatf("model %s 0x%04h: resp %0d data 0x%08h, expected resp %0d",
                         write ? "write" : "read", addr, req.model_resp, req.model_data, resp));
    end
  endtask

  task rules_read_counters();
    bit [31:0] value;
    for (bit [15:0] addr = REG_COUNTERS; addr <= REG_RPT_DROP_OFF; addr += 4) begin
      reg_read(addr, value);
    end
  endtask

  task test_reg_rules();
    bit [31:0] value;
    bit [31:0] status;
    bit [15:0] inactive;
    bit [15:0] aligned[$];
    bit [15:0] read_only[$];
    bit [15:0] write_only[$];
    bit [15:0] stage_data = REG_STAGE_BASE + RULES_STAGE_DEFAULT_DATA;
    standard_setup("rx_errors");

    // Beats discarded outside a frame raise no receive error
    for (int i = 0; i < frame_count; i++) begin
      if (tb_meta(i, "stray", 0) != 0) send_frames(i, 1);
    end
    wait_quiet();
    reg_read(REG_IRQ_STATUS, value);
    reg_read(REG_RX_DISCARD, value);
    if (value == 0) begin
      tb_error("no beat was discarded");
    end

    // Counters and the receive error bit set. The 9,300-byte frame of the
    // file is left out, because it would run longer than the reduced delay
    // line and test nothing here.
    for (int i = 0; i < frame_count; i++) begin
      if (tb_pcap_len(i) <= 1024) send_frames(i, 1);
    end
    wait_quiet();
    reg_write(REG_IRQ_ENABLE, 32'h3F);
    reg_read(REG_IRQ_STATUS, value);
    if (!value[5]) begin
      tb_error("IRQ_STATUS.receive_error not set by the errored frames");
    end
    rules_read_counters();
    reg_read(REG_STATUS, status);
    inactive = REG_BANK_BASE + (status[STATUS_ACTIVE_BANK] ? 16'h0 : 16'h1000);

    // Addresses that are not a multiple of 4
    aligned = '{
        REG_CTRL,
        REG_IRQ_STATUS,
        REG_COUNTER_CLEAR,
        REG_BANK_SWITCH,
        REG_TBL_CMD,
        REG_TBL_WDATA,
        REG_NODE_ID,
        REG_MTU + 16'd12,
        REG_COUNTERS,
        stage_data,
        inactive + RULES_SHIM_PORT
    };
    reg_write(REG_NODE_ID, 32'h1234_5678);
    reg_write(stage_data, 32'h8765_4321);
    reg_write(inactive + RULES_SHIM_PORT, 32'h0000_1111);
    foreach (aligned[i]) begin
      for (int offset = 1; offset < 4; offset++) begin
        rules_touch(1'b1, aligned[i] + 16'(offset), 32'hFFFF_FFFF, 4'hF, RESP_SLVERR);
        rules_touch(1'b0, aligned[i] + 16'(offset), 32'h0, 4'hF, RESP_SLVERR);
      end
      if (aligned[i] != REG_COUNTER_CLEAR && aligned[i] != REG_BANK_SWITCH &&
          aligned[i] != REG_TBL_CMD) begin
        reg_read(aligned[i], value);
      end
    end
    reg_read(REG_STATUS, value);
    reg_read(REG_TBL_STATUS, value);
    rules_read_counters();

    // Writes to read-only registers are ignored with OKAY
    read_only = '{
        REG_ID,
        REG_VERSION,
        REG_STATUS,
        REG_TBL_STATUS,
        REG_TBL_RDATA,
        REG_TBL_RDATA + 16'd64,
        REG_COUNTERS,
        REG_RX_DISCARD,
        REG_RPT_SENT,
        REG_RPT_BASE + REG_RPT_SEQ,
        REG_STAGE_COUNTERS,
        REG_ECC_LOG,
        REG_ECC_LOG + 16'd12
    };
    foreach (read_only[i]) begin
      rules_touch(1'b1, read_only[i], 32'hFFFF_FFFF, 4'hF, RESP_OKAY);
      reg_read(read_only[i], value);
    end

    // Write-only registers read as zero
    write_only = '{REG_TBL_CMD, REG_COUNTER_CLEAR, REG_BANK_SWITCH};
    foreach (write_only[i]) begin
      rules_touch(1'b0, write_only[i], 32'h0, 4'hF, RESP_OKAY);
    end

    // Partial strobes on the write-only and write-one-to-clear registers
    // are refused and start nothing. TBL_RDATA shows whether the refused
    // command read another entry.
    rules_wdata(32'h0E00_0000);
    rules_command(1, TABLE_SAL, 0, 3, 1'b0);
    rules_command(0, TABLE_SAL, 0, 3, 1'b0);
    reg_write(REG_TBL_INDEX, 32'h0);
    foreach (write_only[i]) begin
      rules_touch(1'b1, write_only[i], write_only[i] == REG_TBL_CMD ?
                  rules_command_word(0, TABLE_SAL, 0) : 32'h1, 4'h1, RESP_SLVERR);
      rules_touch(1'b1, write_only[i], write_only[i] == REG_TBL_CMD ?
                  rules_command_word(0, TABLE_SAL, 0) : 32'h1, 4'h7, RESP_SLVERR);
    end
    rules_touch(1'b1, REG_IRQ_STATUS, 32'h3F, 4'h1, RESP_SLVERR);
    rules_touch(1'b1, REG_IRQ_STATUS, 32'h3F, 4'hE, RESP_SLVERR);
    rules_touch(1'b1, REG_ECC_UNCORR, 32'hFFFF_FFFF, 4'h3, RESP_SLVERR);
    wait_cycles(4);
    reg_read(REG_STATUS, value);
    reg_read(REG_TBL_STATUS, value);
    for (int w = 0; w < 2; w++) reg_read(REG_TBL_RDATA + 16'(4 * w), value);
    reg_read(REG_IRQ_STATUS, value);
    rules_read_counters();

    // Writes of zero to COUNTER_CLEAR, BANK_SWITCH and IRQ_STATUS change
    // nothing, and a bank switch write of zero raises no pending bit
    rules_touch(1'b1, REG_COUNTER_CLEAR, 32'h0, 4'hF, RESP_OKAY);
    rules_touch(1'b1, REG_BANK_SWITCH, 32'h0, 4'hF, RESP_OKAY);
    rules_touch(1'b1, REG_IRQ_STATUS, 32'h0, 4'hF, RESP_OKAY);
    reg_read(REG_STATUS, value);
    reg_read(REG_IRQ_STATUS, value);
    rules_read_counters();

    // COUNTER_CLEAR with bit 0 clears every counter
    rules_touch(1'b1, REG_COUNTER_CLEAR, 32'h1, 4'hF, RESP_OKAY);
    wait_cycles(4);
    rules_read_counters();
    for (bit [15:0] addr = REG_STAGE_COUNTERS; addr < REG_STAGE_COUNTERS + 16'(16 * mi_pkg::NUM_STAGES);
         addr += 4) begin
      reg_read(addr, value);
    end
    finish();
  endtask

  // ==========================================================================
  // A read and a write of one register in one cycle
  // ==========================================================================
  // Accesses are performed in the order in which they complete at the
  // slave, and a write that completes in the cycle of a read is performed
  // first (datasheet, section 14.1). The read's expected value is taken
  // from the model before or after the write by that order, so the read is
  // not compared in the order of the responses.
  localparam int MEET_OFFSETS = 7;
  localparam int MEET_ROUNDS = 3;

  int meet_same_cycle;
  int meet_read_first;
  int meet_write_first;

  task meet_pair(bit [15:0] addr, int read_delay);
    tb_axil_req  write_req;
    tb_axil_req  read_req;
    int unsigned old_value;
    int unsigned new_value;
    int unsigned expected;
    bit [31:0]   data = $urandom();
    if (mi_dpi_reg_read(32'(addr), old_value) != 0) begin
      tb_error($sformatf("model refuses a read of 0x%04h", addr));
      return;
    end
    @(tick);
    if (read_delay < 0) begin
      read_req = env.axil.read(addr, 1'b0);
      wait_cycles(-read_delay);
      write_req = env.axil.write(addr, data);
    end else begin
      write_req = env.axil.write(addr, data);
      wait_cycles(read_delay);
      read_req = env.axil.read(addr, 1'b0);
    end
    wait_req(write_req);
    wait_req(read_req);
    void'(mi_dpi_reg_read(32'(addr), new_value));
    if (read_req.perform_cycle == write_req.perform_cycle) meet_same_cycle++;
    if (read_req.perform_cycle >= write_req.perform_cycle) begin
      meet_write_first++;
      expected = new_value;
    end else begin
      meet_read_first++;
      expected = old_value;
    end
    if (read_req.resp != RESP_OKAY || write_req.resp != RESP_OKAY || read_req.rdata != expected)
    begin
      tb_error($sformatf(
               "meet 0x%04h: read in cycle %0d returned 0x%08h resp %0d, write in cycle %0d, expected 0x%08h",
               addr, read_req.perform_cycle, read_req.rdata, read_req.resp,
               write_req.perform_cycle, expected));
    end
  endtask

  task test_reg_meet();
    bit [31:0] status;
    bit [15:0] regs[$];
    env.open_captures(base);
    wait_reset_done();
    wait_sweep();
    env.axil.delay_max   = 0;
    env.axil.ready_pct   = 100;
    env.axil.outstanding = 1;
    reg_read(REG_STATUS, status);
    regs = '{
        REG_NODE_ID,
        REG_REPORT_BITMAP,
        REG_TBL_WDATA,
        REG_TBL_INDEX,
        REG_MTU + 16'd20,
        REG_FW_REFRESH,
        REG_RPT_BASE + 16'(2) * REG_RPT_STRIDE + REG_RPT_RATE,
        REG_STAGE_BASE + RULES_STAGE_DEFAULT_DATA + 16'd4,
        REG_BANK_BASE + (status[STATUS_ACTIVE_BANK] ? 16'h0 : 16'h1000) + RULES_SHIM_PORT
    };
    for (int round = 0; round < MEET_ROUNDS; round++) begin
      foreach (regs[i]) begin
        for (int delay = -(MEET_OFFSETS / 2); delay <= MEET_OFFSETS / 2; delay++) begin
          meet_pair(regs[i], delay);
        end
      end
    end
    $display("MEASURE reg_meet same_cycle=%0d write_first=%0d read_first=%0d", meet_same_cycle,
             meet_write_first, meet_read_first);
    if (meet_same_cycle == 0 || meet_read_first == 0) begin
      tb_error("no read met a write in its cycle, or none was performed before one");
    end
    finish();
  endtask

  // ==========================================================================
  // Table command during the reset sweep
  // ==========================================================================
  // A table command issued during the sweep waits until the sweep ends
  // (datasheet, section 12), so TBL_STATUS.busy reads high until then and
  // the write is not wiped by the sweep. The entry written is the last of
  // its table, which the sweep would reach last. The first access is
  // presented in the first cycle after reset.
  localparam int SWEEP_READ_SPACING = 64;

  task sweep_command(int table_code, int stage, bit [31:0] index);
    tb_axil_req first;
    tb_axil_req command;
    tb_axil_req reads[$];
    longint     done_cycle;
    int         checked = 0;
    bit [31:0]  value;
    first = env.axil.write(REG_TBL_WDATA, 32'hC0DE_0000 | 32'(table_code));
    wait_reset_done();
    mi_dpi_hold_commands(1);
    reg_write(REG_TBL_WDATA + 16'd4, 32'h8000_00A5 | 32'(stage << 8));
    reg_write(REG_TBL_INDEX, index);
    command = env.axil.write(REG_TBL_CMD, rules_command_word(1, table_code, stage));
    wait_req(command);
    check_issue("first write after reset", first, env.reset_end);
    if (!env.sweep_wait) begin
      tb_error("the sweep ended before the table command was written");
    end

    // Busy until the sweep has ended
    while (env.sweep_wait && !stop_request) begin
      reads.push_back(env.axil.read(REG_TBL_STATUS, 1'b0));
      reads.push_back(env.axil.read(REG_STATUS, 1'b0));
      wait_req(reads[$]);
      wait_cycles(SWEEP_READ_SPACING);
    end
    foreach (reads[i]) begin
      if (reads[i].perform_cycle >= env.sweep_end) continue;
      checked++;
      if (reads[i].addr == REG_TBL_STATUS && reads[i].rdata != RULES_STATUS_BUSY) begin
        tb_error($sformatf("TBL_STATUS 0x%02h in cycle %0d of the sweep, busy alone expected",
                           reads[i].rdata, reads[i].perform_cycle - env.reset_end));
      end
      if (reads[i].addr == REG_STATUS &&
          (!reads[i].rdata[STATUS_SWEEP_BUSY] || !reads[i].rdata[RULES_HOLD_STATUS_BIT])) begin
        tb_error($sformatf("STATUS 0x%02h in cycle %0d of the sweep, sweep and table busy expected",
                           reads[i].rdata, reads[i].perform_cycle - env.reset_end));
      end
    end
    poll_status(REG_TBL_STATUS, TBL_STATUS_BUSY, "TBL_STATUS.busy");
    done_cycle = cycle;
    mi_dpi_command_done(0);
    mi_dpi_hold_commands(0);
    reg_read(REG_TBL_STATUS, value);
    $display("MEASURE sweep_command table=%0d sweep_cycles=%0d reads_in_sweep=%0d done_by=%0d",
             table_code, env.sweep_end - env.reset_end, checked, done_cycle - env.sweep_end);
    if (checked == 0) begin
      tb_error("no status read was performed during the sweep");
    end

    // The entry as written, and its neighbour as the sweep left it
    rules_command(0, table_code, stage, index, 1'b0);
    rules_command(0, table_code, stage, index - 1, 1'b0);
  endtask

  task test_sweep_command();
    env.open_captures(base);
    env.axil.delay_max = 0;
    wait_last_reset_cycle();
    sweep_command(TABLE_SAL, mi_pkg::NUM_STAGES - 1, 32'(mi_pkg::SAL_WORDS - 1));
    wait_quiet();

    // The same after a reset of a running block, on the last flow record
    env.request_reset(4);
    wait_last_reset_cycle();
    sweep_command(TABLE_FLOW, 0, 32'(mi_pkg::FW_RECORDS - 1));
    finish();
  endtask
