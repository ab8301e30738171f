// ============================================================================
// tb_test_refuse.svh : accesses refused while a command is pending
// ============================================================================

  // ==========================================================================
  // Pending commands
  // ==========================================================================
  localparam int REFUSE_STAGE = 0;
  localparam int REFUSE_OTHER_STAGE = 1;
  localparam int REFUSE_INDEX = 5;
  localparam int REFUSE_TRIES = 4;
  localparam int REFUSE_PROBES = 6;
  localparam bit [15:0] REFUSE_SHIM_PORT = 16'h0904;

  // A read performed this many cycles after the command's write sees the
  // pending bit, so the first pending cycle is no later
  localparam int REFUSE_SEEN_AFTER = 2;

  // A write is performed no earlier than this many cycles after the write
  // before it, so no write can meet the pending bit before this offset
  localparam int REFUSE_WRITE_SPACING = 7;

  typedef enum int {
    REFUSE_ON_TABLE,
    REFUSE_ON_SWITCH
  } refuse_pending_e;

  // Cycles from pushing a request to the cycle it is performed
  int refuse_read_lead;
  int refuse_write_lead;

  // Offsets from the command's cycle to the first and the last cycle in
  // which a read sees the pending bit, and to the earliest cycle in which
  // a write can meet it
  int refuse_first   [2];
  int refuse_last    [2];
  int refuse_earliest[2];
  int refuse_counter;

  function bit [15:0] refuse_status_addr(refuse_pending_e kind);
    return kind == REFUSE_ON_TABLE ? REG_TBL_STATUS : REG_STATUS;
  endfunction

  function int refuse_status_bit(refuse_pending_e kind);
    return kind == REFUSE_ON_TABLE ? TBL_STATUS_BUSY : STATUS_SWITCH_PENDING;
  endfunction

  function bit [31:0] refuse_command_word(int stage);
    return 32'h1 | (32'(TABLE_SAL) << 4) | (32'(stage) << 8);
  endfunction

  // The pending command: a stateful word of stage 0 with new data each
  // time, or a bank switch
  function tb_axil_req refuse_push_command(refuse_pending_e kind);
    if (kind == REFUSE_ON_SWITCH) return env.axil.write(REG_BANK_SWITCH, 32'h1);
    return env.axil.write(REG_TBL_CMD, refuse_command_word(REFUSE_STAGE));
  endfunction

  task refuse_prepare(refuse_pending_e kind);
    refuse_counter++;
    if (kind == REFUSE_ON_TABLE) begin
      reg_write(REG_TBL_INDEX, 32'(REFUSE_INDEX));
      reg_write(REG_TBL_WDATA, 32'h5100_0000 + 32'(refuse_counter));
      reg_write(REG_TBL_WDATA + 16'd4, 32'hA500_0000 + 32'(refuse_counter));
    end
  endtask

  // Waits until the pending bit reads clear, then completes the command
  // in the model
  task refuse_complete(refuse_pending_e kind);
    poll_status(refuse_status_addr(kind), refuse_status_bit(kind),
                kind == REFUSE_ON_TABLE ? "TBL_STATUS.busy" : "STATUS.switch_pending");
    mi_dpi_command_done(int'(kind));
  endtask

  // --------------------------------------------------------------------------
  // Calibration
  // --------------------------------------------------------------------------
  task refuse_measure_leads();
    tb_axil_req req;
    longint     pushed;
    pushed = cycle;
    req    = env.axil.read(REG_ID, 1'b0);
    wait_req(req);
    refuse_read_lead = int'(req.perform_cycle - pushed);
    @(tick);
    pushed = cycle;
    req    = env.axil.write(REG_NODE_ID, 32'h0);
    wait_req(req);
    refuse_write_lead = int'(req.perform_cycle - pushed);
    $display("MEASURE refuse read_lead=%0d write_lead=%0d", refuse_read_lead,
             refuse_write_lead);
  endtask

  // Two writes pushed in one cycle, the second performed as early as the
  // slave allows
  task refuse_measure_spacing();
    tb_axil_req first;
    tb_axil_req second;
    int         spacing;
    @(tick);
    first  = env.axil.write(REG_NODE_ID, 32'h0);
    second = env.axil.write(REG_NODE_ID, 32'h0);
    wait_req(first);
    wait_req(second);
    spacing = int'(second.perform_cycle - first.perform_cycle);
    $display("MEASURE refuse write_spacing=%0d", spacing);
    if (spacing < REFUSE_WRITE_SPACING) begin
      tb_error($sformatf("refuse: write performed %0d cycles after the one before it, before %0d",
                         spacing, REFUSE_WRITE_SPACING));
    end
  endtask

  // One command with one read performed offset cycles after it. Returns
  // the pending bit the read saw.
  task refuse_probe(refuse_pending_e kind, int offset, output bit busy);
    tb_axil_req command;
    tb_axil_req probe;
    longint     pushed;
    refuse_prepare(kind);
    @(tick);
    pushed  = cycle;
    command = refuse_push_command(kind);
    wait_until_cycle(pushed + longint'(refuse_write_lead) + longint'(offset) -
                     longint'(refuse_read_lead));
    probe = env.axil.read(refuse_status_addr(kind), 1'b0);
    wait_req(probe);
    wait_req(command);
    busy = probe.rdata[refuse_status_bit(kind)];
    if (probe.perform_cycle - command.perform_cycle != longint'(offset)) begin
      tb_error($sformatf("refuse: probe at offset %0d landed at %0d", offset,
                         probe.perform_cycle - command.perform_cycle));
    end
    refuse_complete(kind);
  endtask

  // Polls once at full rate for the rough edges, then probes single cycles
  // around them
  task refuse_calibrate(refuse_pending_e kind);
    tb_axil_req command;
    tb_axil_req probe;
    int         first = -1;
    int         last = -1;
    int         clear = -1;
    bit         busy;
    refuse_prepare(kind);
    command = refuse_push_command(kind);
    wait_req(command);
    for (int i = 0; i < poll_limit && clear < 0 && !stop_request; i++) begin
      int offset;
      probe = env.axil.read(refuse_status_addr(kind), 1'b0);
      wait_req(probe);
      offset = int'(probe.perform_cycle - command.perform_cycle);
      if (probe.rdata[refuse_status_bit(kind)]) begin
        if (first < 0) first = offset;
        last = offset;
      end else begin
        clear = offset;
      end
    end
    mi_dpi_command_done(int'(kind));
    if (first < 0 || clear < 0) begin
      tb_error($sformatf("refuse: pending bit of kind %0d never seen or never cleared", kind));
      return;
    end

    for (int k = 0; k < REFUSE_PROBES && first > 0; k++) begin
      refuse_probe(kind, first - 1, busy);
      if (!busy) break;
      first--;
    end
    for (int k = 0; k < REFUSE_PROBES && last + 1 < clear; k++) begin
      refuse_probe(kind, last + 1, busy);
      if (!busy) break;
      last++;
    end
    refuse_first[kind]    = first;
    refuse_last[kind]     = last;
    refuse_earliest[kind] = first > REFUSE_WRITE_SPACING ? first : REFUSE_WRITE_SPACING;
    $display("MEASURE refuse kind=%0d first=%0d earliest=%0d last=%0d", kind, first,
             refuse_earliest[kind], last);
    if (first > REFUSE_SEEN_AFTER) begin
      tb_error($sformatf("refuse: pending bit of kind %0d first read high at offset %0d, after %0d",
                         kind, first, REFUSE_SEEN_AFTER));
    end
    if (refuse_earliest[kind] > last) begin
      tb_error($sformatf("refuse: pending bit of kind %0d clear before offset %0d of a write",
                         kind, refuse_earliest[kind]));
    end
  endtask

  // --------------------------------------------------------------------------
  // One refused access
  // --------------------------------------------------------------------------
  // The access is pushed so that it is performed at the offset, which is
  // the earliest cycle in which a write can meet the pending bit or the
  // last cycle in which a read sees it. The response must refuse the
  // access, except a table command during a bank switch, and is also
  // compared with the model, which still holds the command pending.
  task refuse_access(refuse_pending_e kind, bit last_cycle, bit [15:0] addr, bit [31:0] data);
    int       target = last_cycle ? refuse_last[kind] : refuse_earliest[kind];
    int       lead = refuse_write_lead;
    bit [1:0] expected;
    expected = kind == REFUSE_ON_SWITCH && addr == REG_TBL_CMD ? RESP_OKAY : RESP_SLVERR;
    for (int attempt = 0; attempt < REFUSE_TRIES && !stop_request; attempt++) begin
      tb_axil_req command;
      tb_axil_req access;
      longint     pushed;
      int         landed;
      refuse_prepare(kind);
      @(tick);
      pushed  = cycle;
      command = refuse_push_command(kind);
      wait_until_cycle(pushed + longint'(refuse_write_lead) + longint'(target) - longint'(lead));
      access = env.axil.write(addr, data);
      wait_req(access);
      landed = int'(access.perform_cycle - command.perform_cycle);
      refuse_complete(kind);
      if (kind == REFUSE_ON_SWITCH && addr == REG_TBL_CMD) refuse_complete(REFUSE_ON_TABLE);
      if (landed == target) begin
        if (access.resp != expected) begin
          tb_error($sformatf("refuse: write to 0x%04h at offset %0d answered %0d, expected %0d",
                             addr, landed, access.resp, expected));
        end
        env.cover_points.sample_refuse(int'(kind), addr, last_cycle);
        $display("MEASURE refuse kind=%0d addr=0x%04h target=%0d landed=%0d resp=%0d", kind,
                 addr, target, landed, access.resp);
        return;
      end
      lead += landed - target;
    end
    tb_error($sformatf("refuse: access to 0x%04h never landed at offset %0d", addr, target));
  endtask

  // ==========================================================================
  // Refusals while a table command or a bank switch is pending
  // ==========================================================================
  // Each pending command is timed once from the bit a read sees, then
  // repeated with one access landing in the earliest cycle a write can
  // meet and in the last cycle of that bit. The entries, the indirect
  // registers and the parse banks are read back against the model
  // afterwards.
  task test_refuse();
    bit [31:0] status;
    bit [15:0] new_bank;
    bit        program_bank;
    standard_setup("race");
    env.axil.delay_max   = 0;
    env.axil.ready_pct   = 100;
    env.axil.outstanding = 2;
    reg_read(REG_STATUS, status);
    program_bank = status[STATUS_ACTIVE_BANK];
    mi_dpi_hold_commands(1);
    wait_quiet();
    refuse_measure_leads();
    refuse_measure_spacing();

    // Table command busy
    refuse_calibrate(REFUSE_ON_TABLE);
    for (int position = 0; position < 2; position++) begin
      refuse_access(REFUSE_ON_TABLE, position[0], REG_TBL_CMD,
                    refuse_command_word(REFUSE_OTHER_STAGE));
      refuse_access(REFUSE_ON_TABLE, position[0], REG_TBL_INDEX, 32'(REFUSE_INDEX + 1));
      refuse_access(REFUSE_ON_TABLE, position[0], REG_TBL_WDATA, 32'hDEAD_0000);
    end
    mi_dpi_hold_commands(0);
    read_table(TABLE_SAL, REFUSE_STAGE, REFUSE_INDEX, 2);
    read_table(TABLE_SAL, REFUSE_OTHER_STAGE, REFUSE_INDEX, 2);
    read_table(TABLE_SAL, REFUSE_STAGE, REFUSE_INDEX + 1, 2);
    reg_read(REG_TBL_INDEX, status);
    reg_read(REG_TBL_WDATA, status);

    // Bank switch pending. The bank written is the one that becomes
    // active, which only the pending switch protects. A table command
    // written meanwhile is accepted.
    reg_write(REG_TBL_INDEX, 32'(REFUSE_INDEX));
    reg_write(REG_TBL_WDATA, 32'h0BAD_0001);
    mi_dpi_hold_commands(1);
    refuse_calibrate(REFUSE_ON_SWITCH);
    for (int position = 0; position < 2; position++) begin
      reg_read(REG_STATUS, status);
      new_bank = REG_BANK_BASE + (status[STATUS_ACTIVE_BANK] ? 16'h0 : 16'h1000);
      refuse_access(REFUSE_ON_SWITCH, position[0], REG_BANK_SWITCH, 32'h1);
      refuse_access(REFUSE_ON_SWITCH, position[0], REG_TBL_CMD,
                    refuse_command_word(REFUSE_OTHER_STAGE));
      refuse_access(REFUSE_ON_SWITCH, position[0], new_bank + REFUSE_SHIM_PORT, 32'h0000_BEEF);
    end
    mi_dpi_hold_commands(0);
    reg_read(REG_STATUS, status);
    for (int bank = 0; bank < 2; bank++) begin
      reg_read(REG_BANK_BASE + 16'(bank * 'h1000) + REFUSE_SHIM_PORT, status);
    end
    read_table(TABLE_SAL, REFUSE_OTHER_STAGE, REFUSE_INDEX, 2);

    // Frames on the bank the program was loaded into
    env.axil.outstanding = 1;
    reg_read(REG_STATUS, status);
    if (status[STATUS_ACTIVE_BANK] != program_bank) begin
      tb_prog_clear();
      tb_prog_bank_switch();
      send_program();
    end
    send_frames(0, frame_count);
    finish();
  endtask
