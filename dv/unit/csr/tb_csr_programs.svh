// =============================================================================
// tb_csr_programs.svh : test programs of the configuration testbench
// =============================================================================

// ===========================================================================
// Knobs
// ===========================================================================
localparam int KNOB_EVENTS = 0;
localparam int KNOB_ECC_FLAGS = 1;
localparam int KNOB_UNOWNED = 2;
localparam int KNOB_MAINT_READY = 3;
localparam int KNOB_DELAY = 4;
localparam int KNOB_READY = 5;

function automatic void set_knob(input int which, input int value);
  case (which)
    KNOB_EVENTS: begin
      event_pct = value;
      ecc_pct   = value / 2;
    end
    KNOB_ECC_FLAGS:   ecc_flag_pct = value;
    KNOB_UNOWNED:     unowned_pct = value;
    KNOB_MAINT_READY: maint_ready_pct = value;
    KNOB_DELAY:       delay_max = value;
    KNOB_READY:       ready_pct = value;
    default:          fail($sformatf("unknown knob %0d", which));
  endcase
endfunction

function automatic logic [31:0] command(input int op, input int table_code, input int stage);
  return 32'(op) | (32'(table_code) << 4) | (32'(stage) << 8);
endfunction

function automatic frame_events_t one_event(input int bit_index);
  frame_events_t value;
  value = '0;
  value[bit_index] = 1'b1;
  return value;
endfunction

// ===========================================================================
// Register header
// ===========================================================================
function automatic void header_is(input string name, input longint value);
  longint found;
  found = tb_csr_header_value(name);
  if (found != value) begin
    fail($sformatf("mi_regs.h %s = 0x%0x, expected 0x%0x", name, found, value));
  end
endfunction

function automatic void check_header();
  header_is("ID", 'h0000);
  header_is("VERSION", 'h0004);
  header_is("CTRL", 'h0008);
  header_is("STATUS", 'h000C);
  header_is("IRQ_STATUS", 'h0010);
  header_is("IRQ_ENABLE", 'h0014);
  header_is("SCRUB_INTERVAL", 'h0018);
  header_is("COUNTER_CLEAR", 'h001C);
  header_is("BANK_SWITCH", 'h0020);
  header_is("ECC_UNCORR", 'h0024);
  header_is("RUNT_LIMIT", 'h0100);
  header_is("GIANT_LIMIT", 'h0104);
  header_is("ID_VALUE", 'h4D49_4E54);
  header_is("VERSION_VALUE", 'h0001_0000);
  header_is("SCRUB_INTERVAL_RESET", 'h1000);
  header_is("CTRL_FW_ENABLE", 'h1);
  header_is("CTRL_RPT_ENABLE", 'h2);
  header_is("CTRL_SCRUB_ENABLE", 'h4);
  header_is("STATUS_SWEEP_BUSY", 'h1);
  header_is("STATUS_ACTIVE_BANK", 'h2);
  header_is("STATUS_SWITCH_PENDING", 'h4);
  header_is("STATUS_TABLE_BUSY", 'h8);
  header_is("IRQ_ECC_CORR", 'h1);
  header_is("IRQ_ECC_UNCORR", 'h2);
  header_is("IRQ_PARSE_ERR", 'h4);
  header_is("IRQ_TRUNCATED", 'h8);
  header_is("IRQ_RPT_DROP", 'h10);
  header_is("IRQ_RX_ERR", 'h20);
  header_is("TBL_CMD", 'h0300);
  header_is("TBL_INDEX", 'h0304);
  header_is("TBL_STATUS", 'h0308);
  header_is("TBL_WDATA0", 'h0340);
  header_is("TBL_WDATA16", 'h0380);
  header_is("TBL_RDATA0", 'h03A0);
  header_is("TBL_RDATA16", 'h03E0);
  header_is("TBL_WORDS", 17);
  header_is("TBL_CMD_WRITE_EM_S5", 'h501);
  header_is("TBL_CMD_READ_FWQ", 'h60);
  header_is("TBL_STATUS_BUSY", 'h1);
  header_is("TBL_STATUS_DONE", 'h2);
  header_is("TBL_STATUS_ECC_CORR", 'h4);
  header_is("TBL_STATUS_ECC_UNCORR", 'h8);
  header_is("TBL_STATUS_ERROR", 'h10);
  header_is("TABLE_EM", 0);
  header_is("TABLE_TCM", 1);
  header_is("TABLE_TCM_RESULT", 2);
  header_is("TABLE_ACTION", 3);
  header_is("TABLE_SAL", 4);
  header_is("TABLE_FW_RECORD", 5);
  header_is("TABLE_FW_QUEUE", 6);
  header_is("EM_INDEX_1_511_4", 'h1_FF84);
  header_is("CNT_RX_FRAMES", 'h0800);
  header_is("CNT_RPT_DROP_OFF", 'h0844);
  header_is("CNT_SINK_STRIP", 'h0848);
  header_is("CNT_SINK_ERR", 'h084C);
  header_is("SINK_PORTS", 'h0418);
  header_is("SINK_PORTS_MASK", 'hFF);
  header_is("CNT_EM_HIT0", 'h0880);
  header_is("CNT_TCM_MISS5", 'h08DC);
  header_is("ECC_CORR0", 'h0A00);
  header_is("ECC_INFO30", 'h0BEC);
  header_is("ECC_INFO_UNCORR", 'h1_0000);
  header_is("RAM_FW", 30);
  header_is("NUM_RAMS", 31);
  header_is("STAGE_CTRL1", 'h1100);
  header_is("SAL_INSTR_H_2_7", 'h12BC);
  header_is("PG_LEN_1_63", 'h37F4);
  header_is("CMAP_0_63", 'h28FC);
  header_is("PRS_SHIM_DSCP1", 'h3908);
  header_is("RPT_SEQ3", 'h06F4);
  header_is("MTU7", 'h043C);
  header_is("FW_TIME_SHIFT", 'h0544);
  header_is("SAL_OUT_SEL", 'hC00_0000_0000);
  header_is("FW_HI_SIGNATURE", 'h3FFF_C000);
  header_is("NO_SUCH_NAME", -1);
endfunction

// ===========================================================================
// Directed program
// ===========================================================================
function automatic void read_every_register();
  for (int a = 0; a <= 'h24; a += 4) rd(a);
  for (int a = 'h28; a < 'h100; a += 'h24) rd(a);
  rd(R_TBL_CMD);
  rd(R_TBL_INDEX);
  rd(R_TBL_STATUS);
  rd('h030C);
  rd('h033C);
  for (int i = 0; i < TBL_WORDS; i++) rd(R_TBL_WDATA + 4 * i);
  rd(R_TBL_WDATA + 4 * TBL_WORDS);
  rd(R_TBL_RDATA - 4);
  for (int i = 0; i < TBL_WORDS; i++) rd(R_TBL_RDATA + 4 * i);
  rd(R_TBL_RDATA + 4 * TBL_WORDS);
  rd('h03FC);
  for (int i = 0; i <= FRAME_COUNTERS; i++) rd(R_COUNTERS + 4 * i);
  rd('h087C);
  for (int i = 0; i <= 4 * NUM_STAGES; i++) rd(R_STAGE_COUNTERS + 4 * i);
  rd('h09FC);
  for (int i = 0; i < 4 * (LOG_RAMS + 1); i++) rd(R_ECC_LOG + 4 * i);
  rd(U_RUNT);
  rd(U_GIANT);
  rd(U_STAGE_CTRL);
  rd(U_PG_KEY);
  rd(U_NO_READ);
  rd('h0C00);
  rd('hFFFC);
endfunction

function automatic void table_write_read(input int table_code, input int stage,
                                         input int unsigned index, input int words);
  wr(R_TBL_INDEX, index);
  for (int i = 0; i < words; i++) wr(R_TBL_WDATA + 4 * i, 32'(rng.next()));
  wr(R_TBL_CMD, command(1, table_code, stage));
  control(ST_TABLE);
  rd(R_TBL_STATUS);
  wr(R_TBL_CMD, command(0, table_code, stage));
  rd(R_TBL_STATUS);
  control(ST_TABLE);
  rd(R_TBL_STATUS);
  for (int i = 0; i < TBL_WORDS; i++) rd(R_TBL_RDATA + 4 * i);
  control(ST_IDLE);
endfunction

function automatic void bad_command(input int op, input int table_code, input int stage,
                                    input int unsigned index);
  wr(R_TBL_INDEX, index);
  wr(R_TBL_CMD, command(op, table_code, stage));
  rd(R_TBL_STATUS);
  control(ST_IDLE);
endfunction

function automatic void program_directed();
  int          last_stage;
  int unsigned read_only  [10];
  last_stage = NUM_STAGES - 1;
  read_only = '{
      R_ID,
      R_VERSION,
      R_STATUS,
      R_TBL_STATUS,
      R_TBL_RDATA,
      R_TBL_RDATA + 64,
      R_COUNTERS,
      R_STAGE_COUNTERS + 12,
      R_ECC_LOG + 4,
      R_ECC_LOG + 12
  };

  // Write and read in the first cycle after reset, read sees the write
  wr(R_IRQ_ENABLE, 'h2A);
  rd(R_IRQ_ENABLE);
  control(ST_IDLE);
  wr(R_IRQ_ENABLE, 'h0);
  read_every_register();
  control(ST_IDLE);

  // Table command during the sweep waits for its end
  wr(R_TBL_INDEX, 5);
  wr(R_TBL_WDATA, 'h1234_5678);
  wr(R_TBL_WDATA + 4, 'h9ABC_DEF0);
  wr(R_TBL_CMD, command(1, 4, last_stage));
  rd(R_TBL_STATUS);
  rd(R_STATUS);
  control(ST_IDLE);
  wr(R_TBL_WDATA + 8, 'h1);
  wr(R_TBL_INDEX, 6);
  wr(R_TBL_CMD, command(0, 4, last_stage));
  rd(R_TBL_INDEX);
  rd(R_TBL_WDATA + 8);
  control(ST_SWEEP);
  rd(R_STATUS);
  control(ST_TABLE);
  rd(R_TBL_STATUS);
  rd(R_STATUS);
  control(ST_IDLE);

  // Read-write registers
  wr(R_CTRL, 'hFFFF_FFFB);
  rd(R_CTRL);
  wr(R_CTRL, 'h0);
  wr(R_IRQ_ENABLE, 'hFFFF_FFFF);
  rd(R_IRQ_ENABLE);
  wr(R_IRQ_ENABLE, 'h0);
  wr(R_SCRUB_INTERVAL, 'hFFFF_FFFF);
  rd(R_SCRUB_INTERVAL);
  wr(R_SCRUB_INTERVAL, 'h1000);
  wr(R_TBL_INDEX, 'hFFFF_FFFF);
  rd(R_TBL_INDEX);
  for (int i = 0; i < TBL_WORDS; i++) wr(R_TBL_WDATA + 4 * i, 32'(rng.next()));
  for (int i = 0; i < TBL_WORDS; i++) rd(R_TBL_WDATA + 4 * i);

  // Read-only and write-only registers
  foreach (read_only[i]) begin
    wr(read_only[i], 'hFFFF_FFFF);
    rd(read_only[i]);
  end
  rd(R_COUNTER_CLEAR);
  rd(R_BANK_SWITCH);
  rd(R_TBL_CMD);

  // Partial strobes and byte offsets
  for (int strb = 0; strb < 15; strb++) begin
    wr(R_CTRL, 'h7, 4'(strb));
    rd(R_CTRL);
  end
  wr(R_TBL_CMD, command(1, 4, 0), 4'h7);
  rd(R_TBL_STATUS);
  wr(R_CTRL + 1, 'h3);
  rd(R_CTRL + 3);
  wr(R_CTRL + 2, 'h0);
  rd(R_CTRL + 2);

  // Unmapped addresses and the other units
  for (int i = 0; i < 12; i++) begin
    wr(random_unmapped_addr(), 32'(rng.next()));
    rd(random_unmapped_addr());
  end
  wr('h0C00, 'h1);
  wr('hFFFC, 'h1);
  wr(U_RUNT, 64);
  wr(U_GIANT, 'hFFFF_FFFF);
  wr(U_STAGE_CTRL, 1);
  wr(U_PG_KEY, 'hCAFE_F00D);
  wr(U_NO_READ, 1);
  rd(U_RUNT);
  rd(U_GIANT);
  rd(U_STAGE_CTRL);
  rd(U_PG_KEY);
  rd(U_NO_READ);
  control(ST_IDLE);

  // Write and read together, and a read ahead of a late write
  for (int i = 0; i < 4; i++) begin
    wr(R_IRQ_ENABLE, 32'(rng.next()), 4'hF, 0);
    rd(R_IRQ_ENABLE, 0);
    control(ST_IDLE);
    wr(R_IRQ_ENABLE, 32'(rng.next()), 4'hF, 3);
    rd(R_IRQ_ENABLE, 0);
    control(ST_IDLE);
    wr(U_PG_KEY, 32'(rng.next()), 4'hF, 0);
    rd(U_PG_KEY, 0);
    control(ST_IDLE);
  end
  wr(R_IRQ_ENABLE, 'h0);

  // Events one by one into counters, interrupts and the error log
  wr(R_IRQ_ENABLE, 'h3F);
  for (int b = 0; b < $bits(frame_events_t); b++) begin
    pulse_events(one_event(b));
    control(ST_WAIT, 3);
    rd(R_IRQ_STATUS);
    for (int i = 0; i < FRAME_COUNTERS; i++) rd(R_COUNTERS + 4 * i);
    wr(R_IRQ_STATUS, 'h3F);
    rd(R_IRQ_STATUS);
    control(ST_IDLE);
  end
  for (int s = 0; s < NUM_STAGES; s++) begin
    for (int k = 0; k < 4; k++) pulse_stage(s, k);
  end
  control(ST_WAIT, 3);
  for (int i = 0; i < 4 * NUM_STAGES; i++) rd(R_STAGE_COUNTERS + 4 * i);
  pulse_ecc(0, 1'b1, 1'b0, 'h1234, 'h155);
  pulse_ecc(NUM_RAMS - 1, 1'b0, 1'b1, 'hFFFF, 'h3FF);
  pulse_ecc(NUM_RAMS - 1, 1'b1, 1'b0, 'h0001, 'h001);
  pulse_ecc(NUM_RAMS / 2, 1'b1, 1'b1, 'h8000, 'h200);
  control(ST_WAIT, 3);
  rd(R_IRQ_STATUS);
  rd(R_ECC_UNCORR);
  for (int i = 0; i < 4 * LOG_RAMS; i++) rd(R_ECC_LOG + 4 * i);
  wr(R_ECC_UNCORR, 'h1 << (NUM_RAMS / 2));
  rd(R_ECC_UNCORR);
  wr(R_ECC_UNCORR, 'h1 << (NUM_RAMS - 1));
  rd(R_ECC_UNCORR);
  wr(R_ECC_UNCORR, 'h1 << LOG_RAM_FLOW);
  rd(R_ECC_UNCORR);
  wr(R_ECC_UNCORR, 'hFFFF_FFFF);
  wr(R_IRQ_STATUS, 'h1);
  rd(R_IRQ_STATUS);
  wr(R_IRQ_ENABLE, 'h2);
  control(ST_WAIT, 4);
  wr(R_IRQ_STATUS, 'h2);
  control(ST_WAIT, 4);
  wr(R_IRQ_STATUS, 'h3F);
  wr(R_IRQ_ENABLE, 'h0);

  // Counter clear under a stream of events
  knob(KNOB_EVENTS, 30);
  control(ST_WAIT, 200);
  for (int i = 0; i < FRAME_COUNTERS; i += 5) rd(R_COUNTERS + 4 * i);
  wr(R_COUNTER_CLEAR, 'h0);
  rd(R_COUNTERS);
  wr(R_COUNTER_CLEAR, 'h1);
  rd(R_COUNTERS);
  rd(R_STAGE_COUNTERS + 4 * (4 * NUM_STAGES - 1));
  rd(R_ECC_LOG + 16 * LOG_RAM_FLOW);
  rd(R_ECC_LOG + 16 * LOG_RAM_FLOW + 8);
  rd(R_IRQ_STATUS);
  wr(R_IRQ_STATUS, 'h3F);
  rd(R_IRQ_STATUS);
  control(ST_IDLE);
  knob(KNOB_EVENTS, 0);
  control(ST_WAIT, 4);

  // Parse bank switch
  rd(R_STATUS);
  wr(R_BANK_SWITCH, 'h0);
  rd(R_STATUS);
  wr(R_BANK_SWITCH, 'h1);
  wr(R_BANK_SWITCH, 'h1);
  wr(U_PG_KEY, 'h1111_2222);
  rd(R_STATUS);
  rd(U_PG_KEY);
  control(ST_TABLE);
  rd(R_STATUS);
  wr(U_PG_KEY, 'h3333_4444);
  rd(U_PG_KEY);
  wr(R_BANK_SWITCH, 'h1);
  control(ST_TABLE);
  rd(R_STATUS);

  // Every table, first and last entry
  table_write_read(0, 0, 'h0_0000, 9);
  table_write_read(0, last_stage, 'h1_0000 | ((EM_ROWS - 1) << 7) | (EM_WAYS - 1), 9);
  table_write_read(1, 0, TCM_ENTRIES - 1, 9);
  table_write_read(2, last_stage, 0, 5);
  table_write_read(3, 0, ACT_PROGS - 1, 17);
  table_write_read(4, last_stage, SAL_WORDS - 1, 2);
  table_write_read(5, 7, FW_RECORDS - 1, 2);
  table_write_read(6, 3, NUM_QUEUES - 1, 3);

  // Commands that complete at once with an error
  bad_command(2, 4, 0, 0);
  bad_command(3, 4, 0, 0);
  for (int t = 7; t < 16; t++) bad_command(0, t, 0, 0);
  for (int t = 0; t < 5; t++) begin
    for (int s = NUM_STAGES; s < 8; s++) bad_command(1, t, s, 0);
  end
  bad_command(0, 0, 0, EM_WAYS);
  bad_command(0, 0, 0, 'h8);
  bad_command(0, 0, 0, 'h40);
  if (EM_ROWS < 512) bad_command(0, 0, 0, EM_ROWS << 7);
  bad_command(0, 1, 0, TCM_ENTRIES);
  bad_command(1, 2, 0, TCM_ENTRIES);
  bad_command(0, 3, 0, ACT_PROGS);
  bad_command(1, 4, 0, SAL_WORDS);
  bad_command(0, 5, 0, FW_RECORDS);
  bad_command(1, 6, 0, NUM_QUEUES);
  bad_command(0, 6, 0, 'h1_FFFF);
  rd(R_TBL_STATUS);

  // Busy refusals, error and ECC results
  wr(R_TBL_INDEX, 9);
  wr(R_TBL_CMD, command(1, 5, 0));
  wr(R_TBL_CMD, command(0, 5, 0));
  wr(R_TBL_INDEX, 10);
  wr(R_TBL_WDATA + 16, 'h5);
  rd(R_TBL_STATUS);
  rd(R_TBL_INDEX);
  control(ST_TABLE);
  knob(KNOB_ECC_FLAGS, 100);
  for (int i = 0; i < 6; i++) begin
    wr(R_TBL_CMD, command(0, 5, 0));
    control(ST_TABLE);
    rd(R_TBL_STATUS);
    rd(R_TBL_RDATA);
    control(ST_IDLE);
  end
  knob(KNOB_ECC_FLAGS, 0);
  knob(KNOB_UNOWNED, 100);
  wr(R_TBL_CMD, command(0, 6, 0));
  control(ST_TABLE);
  rd(R_TBL_STATUS);
  control(ST_IDLE);
  wr(R_TBL_CMD, command(1, 6, 0));
  control(ST_TABLE);
  rd(R_TBL_STATUS);
  control(ST_IDLE);
  knob(KNOB_UNOWNED, 0);
  wr(R_TBL_CMD, command(0, 6, 0));
  control(ST_TABLE);
  rd(R_TBL_STATUS);
  control(ST_IDLE);

  // Scrub slots beside table commands and a slow request port
  wr(R_SCRUB_INTERVAL, 20);
  control(ST_SPACING, 20);
  wr(R_CTRL, 'h4);
  control(ST_WALK, 40);
  control(ST_SPACING, 0);
  knob(KNOB_MAINT_READY, 20);
  for (int i = 0; i < 8; i++) begin
    wr(R_TBL_INDEX, i);
    wr(R_TBL_CMD, command(i % 2, 3, i % NUM_STAGES));
    control(ST_TABLE);
  end
  wr(R_BANK_SWITCH, 'h1);
  control(ST_TABLE);
  control(ST_WALK, 20);
  wr(R_CTRL, 'h0);
  knob(KNOB_MAINT_READY, 100);
  control(ST_WAIT, RETURN_LAT + 40);
  rd(R_STATUS);
endfunction

// ===========================================================================
// Random programs
// ===========================================================================
function automatic void program_random(input int unsigned operations);
  delay_max       = 3;
  long_delay_pct  = 4;
  ready_pct       = 70;
  event_pct       = 8;
  ecc_pct         = 3;
  maint_ready_pct = 40;
  unowned_pct     = 3;
  ecc_flag_pct    = 15;
  random_ops      = operations;
  random_on       = 1;

  // One write and one read wait for the first cycle after reset
  random_write();
  random_read();
  ops_issued = 2;
  next_reset = 2000;
  reset_gap  = 24000;
endfunction

// ===========================================================================
// Scrub program
// ===========================================================================
function automatic void program_scrub();
  int values[8] = '{5, 0, 15, 16, 17, 33, 100, 1000};

  // Enabled during the sweep, first slot after it
  wr(R_SCRUB_INTERVAL, 16);
  wr(R_CTRL, 'h4);
  control(ST_SWEEP);
  control(ST_SPACING, 16);
  control(ST_WALK, 300);

  // Interval values, set while stopped
  foreach (values[i]) begin
    wr(R_CTRL, 'h0);
    control(ST_IDLE);
    control(ST_WAIT, 40);
    control(ST_SPACING, (values[i] < SCRUB_MIN) ? SCRUB_MIN : values[i]);
    wr(R_SCRUB_INTERVAL, values[i]);
    wr(R_CTRL, 'h4);
    control(ST_WALK, 20);
  end

  // Interval lowered while running
  wr(R_SCRUB_INTERVAL, 200);
  control(ST_SPACING, 200);
  control(ST_WALK, 5);
  control(ST_SPACING, 16);
  wr(R_SCRUB_INTERVAL, 16);
  control(ST_WALK, 20);

  // Whole walk and its wrap, with a table command near the end
  control(ST_WALK, WALK_SLOTS - 200);
  control(ST_SPACING, 0);
  wr(R_TBL_INDEX, 3);
  wr(R_TBL_CMD, command(1, 4, 0));
  control(ST_TABLE);
  wr(R_TBL_CMD, command(0, 4, 0));
  control(ST_TABLE);
  control(ST_SPACING, 16);
  control(ST_WALK, 400);
  wr(R_CTRL, 'h0);
endfunction

// ===========================================================================
// End of test
// ===========================================================================
function automatic void require(input string what, input longint count);
  if (count <= 0) fail($sformatf("never exercised: %s", what));
endfunction

function automatic void finish();
  $display("tb_csr %s: %0d cycles, %0d writes, %0d reads, %0d SLVERR, %0d same-cycle pairs",
           mode_name, cycle, writes_done, reads_done, slverr_seen, ties_seen);
  $display("tb_csr %s: %0d commands (%0d bad, %0d refused while busy), %0d switches (%0d refused)",
           mode_name, ref_model.commands_started, ref_model.commands_bad, ref_model.busy_refusals,
           ref_model.switches_started, ref_model.switches_refused);
  $display("tb_csr %s: %0d scrub slots, %0d spacings checked, %0d resets, %0d first-cycle accesses",
           mode_name, scrub_seq, spacing_checked, resets_done, first_cycle_accesses);

  require("write and read ready in one cycle", longint'(ties_seen) + longint'(mode == MODE_SCRUB));
  require("SLVERR response", slverr_seen + longint'(mode == MODE_SCRUB));
  require("table command", ref_model.commands_started);
  if (mode == MODE_DIRECTED || mode == MODE_RANDOM || mode == MODE_RESET) begin
    require("access in the first cycle after reset", first_cycle_accesses);
    require("refused command", ref_model.commands_bad);
    require("write refused while busy", ref_model.busy_refusals);
    require("parse bank switch", ref_model.switches_started);
    require("refused parse bank switch", ref_model.switches_refused);
    require("read with ECC flags", reads_with_ecc);
    require("slot returned without an owner", unowned_returns);
    require("counter clear", ref_model.clears);
  end
  if (mode == MODE_DIRECTED || mode == MODE_SCRUB) begin
    require("scrub spacing check", spacing_checked);
  end
  if (mode == MODE_SCRUB) begin
    require("whole scrub walk", longint'(scrub_seq >= WALK_SLOTS));
  end
  if (mode == MODE_RESET) begin
    require("reset under traffic", longint'(resets_done >= 5));
  end

  if (errors == 0) begin
    $display("TEST PASSED");
  end else begin
    $display("TEST FAILED: %0d errors", errors);
  end
  $finish;
endfunction
