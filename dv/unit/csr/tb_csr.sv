// =============================================================================
// tb_csr.sv : unit testbench of the configuration unit
// =============================================================================

module tb_csr;

  import mi_pkg::*;
  import mi_tb_pkg::*;
  import mi_csr_ref_pkg::*;

  import "DPI-C" function longint tb_csr_header_value(input string name);

  // Header path length seen by a maintenance slot, request taken to return
  localparam int RETURN_LAT = RX_LAT + HP_LAT;
  localparam int SCRUB_MIN = 16;
  localparam int EM_SLOTS = 2 * EM_ROWS * EM_WAYS;
  localparam int STAGE_SLOTS = EM_SLOTS + TCM_ENTRIES + ACT_PROGS + SAL_WORDS;
  localparam int WALK_SLOTS = NUM_STAGES * STAGE_SLOTS + FW_WORDS;
  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;

  // ===========================================================================
  // Test selection
  // ===========================================================================
  typedef enum int {
    MODE_DIRECTED,
    MODE_RANDOM,
    MODE_RESET,
    MODE_SCRUB
  } mode_e;

  mode_e                          mode;
  string                          mode_name;
  mi_tb_random                    rng;
  mi_csr_ref                      ref_model;
  int unsigned                    errors;
  int unsigned                    cycle_limit;
  longint                         cycle;

  // Stimulus shape
  int                             delay_max;
  int                             long_delay_pct;
  int                             ready_pct;
  int                             event_pct;
  int                             ecc_pct;
  int                             maint_ready_pct;
  int                             unowned_pct;
  int                             ecc_flag_pct;
  int                             random_ops;
  int                             reset_gap;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================
  logic                           clk;
  logic                           rst_n;
  logic                           awvalid;
  logic                           awready;
  logic          [ RB_ADDR_W-1:0] awaddr;
  logic                           wvalid;
  logic                           wready;
  logic          [          31:0] wdata;
  logic          [           3:0] wstrb;
  logic                           bvalid;
  logic                           bready;
  logic          [           1:0] bresp;
  logic                           arvalid;
  logic                           arready;
  logic          [ RB_ADDR_W-1:0] araddr;
  logic                           rvalid;
  logic                           rready;
  logic          [          31:0] rdata;
  logic          [           1:0] rresp;
  rb_req_t                        rb_req;
  rb_rsp_t                        rb_rsp;
  // Register bus as mi_top carries it: a register on the request, the
  // answer register of the unit and a register on the answer
  rb_req_t                        rb_req_top;
  rb_rsp_t                        rb_rsp_unit;
  logic                           sweep_active;
  logic          [          13:0] sweep_addr;
  logic                           maint_valid;
  maint_t                         maint;
  logic                           maint_long;
  logic                           maint_ready;
  logic                           maint_ready_en;
  logic                           maint_done;
  maint_t                         maint_result;
  logic                           switch_pending;
  logic                           active_bank;
  frame_events_t                  events;
  logic          [NUM_STAGES-1:0] em_hit;
  logic          [NUM_STAGES-1:0] em_miss;
  logic          [NUM_STAGES-1:0] tcm_hit;
  logic          [NUM_STAGES-1:0] tcm_miss;
  ecc_event_t    [  NUM_RAMS-1:0] ecc;
  global_ctrl_t                   ctrl;
  logic                           irq;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // mi_rx offers ready from a register, with or without a request shown
  assign maint_ready = maint_ready_en;

  mi_csr u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_axil_awvalid  (awvalid),
      .o_axil_awready  (awready),
      .i_axil_awaddr   (awaddr),
      .i_axil_awprot   (3'b000),
      .i_axil_wvalid   (wvalid),
      .o_axil_wready   (wready),
      .i_axil_wdata    (wdata),
      .i_axil_wstrb    (wstrb),
      .o_axil_bvalid   (bvalid),
      .i_axil_bready   (bready),
      .o_axil_bresp    (bresp),
      .i_axil_arvalid  (arvalid),
      .o_axil_arready  (arready),
      .i_axil_araddr   (araddr),
      .i_axil_arprot   (3'b000),
      .o_axil_rvalid   (rvalid),
      .i_axil_rready   (rready),
      .o_axil_rdata    (rdata),
      .o_axil_rresp    (rresp),
      .o_rb_req        (rb_req),
      .i_rb_rsp        (rb_rsp),
      .o_sweep_active  (sweep_active),
      .o_sweep_addr    (sweep_addr),
      .o_maint_valid   (maint_valid),
      .o_maint         (maint),
      .o_maint_long    (maint_long),
      .i_maint_ready   (maint_ready),
      .i_maint_done    (maint_done),
      .i_maint_result  (maint_result),
      .o_switch_pending(switch_pending),
      .i_active_bank   (active_bank),
      .i_events        (events),
      .i_em_hit        (em_hit),
      .i_em_miss       (em_miss),
      .i_tcm_hit       (tcm_hit),
      .i_tcm_miss      (tcm_miss),
      .i_ecc           (ecc),
      .o_ctrl          (ctrl),
      .o_irq           (irq)
  );

  function automatic void fail(input string message);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, message);
  endfunction

  // ===========================================================================
  // Scripted steps
  // ===========================================================================
  typedef enum int {
    ST_WRITE,
    ST_READ,
    ST_IDLE,
    ST_WAIT,
    ST_SWEEP,
    ST_TABLE,
    ST_PULSE,
    ST_KNOB,
    ST_SPACING,
    ST_WALK
  } step_kind_e;

  typedef struct {
    step_kind_e    kind;
    logic [15:0]   addr;
    logic [31:0]   data;
    logic [3:0]    strb;
    int            count;
    frame_events_t events;
    int            ram;
    bit            corrected;
    bit            uncorrected;
    logic [15:0]   ecc_addr;
    logic [9:0]    syndrome;
    int            stage;
  } step_t;

  step_t steps[$];

  function automatic step_t blank_step(input step_kind_e kind);
    step_t step;
    step.kind        = kind;
    step.addr        = '0;
    step.data        = '0;
    step.strb        = 4'hF;
    step.count       = 0;
    step.events      = '0;
    step.ram         = -1;
    step.corrected   = 1'b0;
    step.uncorrected = 1'b0;
    step.ecc_addr    = '0;
    step.syndrome    = '0;
    step.stage       = -1;
    return step;
  endfunction

  function automatic void wr(input int unsigned addr, input logic [31:0] data,
                             input logic [3:0] strb = 4'hF, input int delay = -1);
    step_t step;
    step       = blank_step(ST_WRITE);
    step.addr  = 16'(addr);
    step.data  = data;
    step.strb  = strb;
    step.count = delay;
    steps.push_back(step);
  endfunction

  function automatic void rd(input int unsigned addr, input int delay = -1);
    step_t step;
    step       = blank_step(ST_READ);
    step.addr  = 16'(addr);
    step.count = delay;
    steps.push_back(step);
  endfunction

  function automatic void knob(input int which, input int value);
    step_t step;
    step       = blank_step(ST_KNOB);
    step.addr  = 16'(which);
    step.count = value;
    steps.push_back(step);
  endfunction

  function automatic void control(input step_kind_e kind, input int count = 0);
    step_t step;
    step       = blank_step(kind);
    step.count = count;
    steps.push_back(step);
  endfunction

  function automatic void pulse_events(input frame_events_t value);
    step_t step;
    step        = blank_step(ST_PULSE);
    step.events = value;
    steps.push_back(step);
  endfunction

  function automatic void pulse_ecc(input int ram, input bit corrected, input bit uncorrected,
                                    input logic [15:0] addr, input logic [9:0] syndrome);
    step_t step;
    step             = blank_step(ST_PULSE);
    step.ram         = ram;
    step.corrected   = corrected;
    step.uncorrected = uncorrected;
    step.ecc_addr    = addr;
    step.syndrome    = syndrome;
    steps.push_back(step);
  endfunction

  function automatic void pulse_stage(input int stage, input int which);
    step_t step;
    step       = blank_step(ST_PULSE);
    step.stage = stage;
    step.count = which;
    steps.push_back(step);
  endfunction

  // ===========================================================================
  // AXI4-Lite master
  // ===========================================================================
  typedef struct {
    bit          write;
    logic [15:0] addr;
    logic [31:0] data;
    logic [3:0]  strb;
    int          delay_addr;
    int          delay_data;
    longint      ready_cycle;
    bit          matched;
    ref_rsp_t    expect_rsp;
  } axi_op_t;

  axi_op_t     write_todo           [$];
  axi_op_t     read_todo            [$];
  axi_op_t     write_wait           [$];
  axi_op_t     read_wait            [$];
  axi_op_t     write_now;
  axi_op_t     read_now;
  bit          write_busy;
  bit          read_busy;
  bit          aw_done;
  bit          w_done;
  bit          ar_done;

  int unsigned writes_done;
  int unsigned reads_done;
  int unsigned slverr_seen;
  int unsigned ties_seen;
  int unsigned first_cycle_accesses;

  function automatic int random_delay();
    if (delay_max == 0) return 0;
    if (rng.chance(long_delay_pct)) return int'(rng.below(24));
    return int'(rng.below(delay_max + 1));
  endfunction

  function automatic void queue_op(input bit write, input logic [15:0] addr,
                                   input logic [31:0] data, input logic [3:0] strb,
                                   input int delay = -1);
    axi_op_t op;
    op            = '{default: '0};
    op.write      = write;
    op.addr       = addr;
    op.data       = data;
    op.strb       = strb;
    op.delay_addr = (delay >= 0) ? delay : random_delay();
    op.delay_data = (delay >= 0) ? delay : random_delay();
    if (write) write_todo.push_back(op);
    else read_todo.push_back(op);
  endfunction

  function automatic bit master_idle();
    return !write_busy && !read_busy && write_todo.size() == 0 && read_todo.size() == 0
        && write_wait.size() == 0 && read_wait.size() == 0;
  endfunction

  function automatic void master_reset();
    write_busy = 0;
    read_busy  = 0;
    write_wait.delete();
    read_wait.delete();
  endfunction

  // Handshakes of the cycle that ends now, then the next op
  function automatic void master_step();
    if (awvalid && awready) aw_done = 1;
    if (wvalid && wready) w_done = 1;
    if (arvalid && arready) ar_done = 1;

    if (write_busy && aw_done && w_done) begin
      write_now.ready_cycle = cycle;
      write_wait.push_back(write_now);
      write_busy = 0;
    end
    if (read_busy && ar_done) begin
      read_now.ready_cycle = cycle;
      read_wait.push_back(read_now);
      read_busy = 0;
    end

    if (!write_busy && write_todo.size() != 0) begin
      write_now  = write_todo.pop_front();
      write_busy = 1;
      aw_done    = 0;
      w_done     = 0;
    end else if (write_busy) begin
      if (!aw_done && write_now.delay_addr > 0) write_now.delay_addr--;
      if (!w_done && write_now.delay_data > 0) write_now.delay_data--;
    end
    if (!read_busy && read_todo.size() != 0) begin
      read_now  = read_todo.pop_front();
      read_busy = 1;
      ar_done   = 0;
    end else if (read_busy) begin
      if (!ar_done && read_now.delay_addr > 0) read_now.delay_addr--;
    end
  endfunction

  // Partial writes and unaligned addresses never reach the register bus
  function automatic bit sent_on_bus(input axi_op_t op);
    return op.addr[1:0] == 2'b00 && (!op.write || op.strb == 4'hF);
  endfunction

  function automatic void check_write_response();
    axi_op_t       op;
    logic    [1:0] expect_resp;
    if (write_wait.size() == 0) begin
      fail("write response without a write");
      return;
    end
    op = write_wait.pop_front();
    writes_done++;
    if (!sent_on_bus(op)) begin
      expect_resp = SLVERR;
    end else if (!op.matched) begin
      fail($sformatf("write 0x%04x answered without a register-bus request", op.addr));
      return;
    end else begin
      expect_resp = (op.expect_rsp.ack && !op.expect_rsp.err) ? OKAY : SLVERR;
    end
    if (bresp != expect_resp) begin
      fail($sformatf(
           "write 0x%04x data 0x%08x strb %h: bresp %0d, expected %0d",
           op.addr,
           op.data,
           op.strb,
           bresp,
           expect_resp
           ));
    end
    if (bresp == SLVERR) slverr_seen++;
  endfunction

  function automatic void check_read_response();
    axi_op_t        op;
    logic    [ 1:0] expect_resp;
    logic    [31:0] expect_data;
    if (read_wait.size() == 0) begin
      fail("read response without a read");
      return;
    end
    op = read_wait.pop_front();
    reads_done++;
    if (!sent_on_bus(op)) begin
      op.expect_rsp = '{ack: 0, err: 0, rdata: '0};
    end else if (!op.matched) begin
      fail($sformatf("read 0x%04x answered without a register-bus request", op.addr));
      return;
    end
    expect_resp = (op.expect_rsp.ack && !op.expect_rsp.err) ? OKAY : SLVERR;
    expect_data = (expect_resp == OKAY) ? op.expect_rsp.rdata : '0;
    if (rresp != expect_resp || rdata !== expect_data) begin
      fail($sformatf(
           "read 0x%04x: rresp %0d data 0x%08x, expected %0d 0x%08x",
           op.addr,
           rresp,
           rdata,
           expect_resp,
           expect_data
           ));
    end
    if (rresp == SLVERR) slverr_seen++;
  endfunction

  // ===========================================================================
  // Register-bus stand-in for the other units
  // ===========================================================================
  logic [13:0] unit_runt;
  logic [13:0] unit_giant;
  logic        unit_stage_enable;
  logic [31:0] unit_pg_key;

  function automatic rb_rsp_t unit_answer(input rb_req_t request);
    rb_rsp_t answer;
    answer = '0;
    if (!request.valid) return answer;
    answer.ack = 1'b1;
    case (int'(request.addr))
      U_RUNT: begin
        answer.rdata = 32'(unit_runt);
        if (request.write) unit_runt = request.wdata[13:0];
      end
      U_GIANT: begin
        answer.rdata = 32'(unit_giant);
        if (request.write) unit_giant = request.wdata[13:0];
      end
      U_STAGE_CTRL: begin
        answer.rdata = 32'(unit_stage_enable);
        if (request.write) unit_stage_enable = request.wdata[0];
      end
      U_PG_KEY: begin
        answer.rdata = unit_pg_key;
        if (request.write) begin
          if (switch_pending) answer.err = 1'b1;
          else unit_pg_key = request.wdata;
        end
      end
      U_NO_READ: begin
        // a refused read may carry data, which the slave must not pass on
        answer.err   = !request.write;
        answer.rdata = 32'hDEAD_BEEF;
      end
      default: answer.ack = 1'b0;
    endcase
    if (request.write) answer.rdata = '0;
    return answer;
  endfunction

  // ===========================================================================
  // Header path stand-in
  // ===========================================================================
  typedef struct {
    longint cycle;
    maint_t slot;
  } return_t;

  return_t                        returns           [$];
  logic        [MAINT_DATA_W-1:0] table_memory      [logic [23:0]];
  longint                         bank_toggle_cycle;
  longint                         scrub_seq;
  longint                         last_scrub_cycle;
  int                             spacing;
  int                             spacing_skip;
  int unsigned                    spacing_checked;
  int unsigned                    scrubs_long;
  longint                         request_marks     [$];
  int unsigned                    commands_returned;
  int unsigned                    reads_with_ecc;
  int unsigned                    unowned_returns;
  int                             maint_wait;

  function automatic maint_t expected_scrub(input longint number);
    maint_t slot;
    longint position;
    longint rest;
    longint bank;
    longint row;
    longint way;
    slot     = '0;
    slot.op  = MOP_SCRUB;
    position = number % WALK_SLOTS;
    if (position < longint'(NUM_STAGES) * STAGE_SLOTS) begin
      slot.stage = 3'(position / STAGE_SLOTS);
      rest = position % STAGE_SLOTS;
      if (rest < EM_SLOTS) begin
        bank = rest / (EM_ROWS * EM_WAYS);
        row = (rest / EM_WAYS) % EM_ROWS;
        way = rest % EM_WAYS;
        slot.table_id = TBL_EM;
        slot.index = MAINT_IDX_W'(bank * 65536 + row * 128 + way);
      end else if (rest < EM_SLOTS + TCM_ENTRIES) begin
        slot.table_id = TBL_TCM_RES;
        slot.index = MAINT_IDX_W'(rest - EM_SLOTS);
      end else if (rest < EM_SLOTS + TCM_ENTRIES + ACT_PROGS) begin
        slot.table_id = TBL_ACT;
        slot.index = MAINT_IDX_W'(rest - EM_SLOTS - TCM_ENTRIES);
      end else begin
        slot.table_id = TBL_SAL;
        slot.index = MAINT_IDX_W'(rest - EM_SLOTS - TCM_ENTRIES - ACT_PROGS);
      end
    end else begin
      slot.table_id = TBL_FW_REC;
      slot.index = MAINT_IDX_W'((position - longint'(NUM_STAGES) * STAGE_SLOTS) * 4);
    end
    return slot;
  endfunction

  function automatic bit lookup_only(input table_e table_id);
    return table_id == TBL_EM || table_id == TBL_TCM_RES || table_id == TBL_ACT;
  endfunction

  // A slot taken from the request port in the cycle that ends now
  function automatic void take_slot();
    maint_t         slot;
    maint_t         expect_slot;
    maint_t         result;
    return_t        item;
    logic    [23:0] key;
    longint         mark;

    slot   = maint;
    result = slot;
    if (ref_model.sweep_busy()) fail("maintenance slot offered during the reset sweep");

    if (slot.op == MOP_SCRUB) begin
      expect_slot = expected_scrub(scrub_seq);
      if (slot.table_id != expect_slot.table_id || slot.stage != expect_slot.stage
          || slot.index != expect_slot.index) begin
        fail($sformatf(
             "scrub %0d: table %0d stage %0d index 0x%05x, expected %0d %0d 0x%05x",
             scrub_seq,
             slot.table_id,
             slot.stage,
             slot.index,
             expect_slot.table_id,
             expect_slot.stage,
             expect_slot.index
             ));
      end
      if (maint_long != lookup_only(slot.table_id)) begin
        fail($sformatf("scrub of table %0d with long flag %0d", slot.table_id, maint_long));
      end
      if (spacing != 0 && last_scrub_cycle >= 0) begin
        if (spacing_skip > 0) begin
          spacing_skip--;
        end else begin
          spacing_checked++;
          if (cycle - last_scrub_cycle != longint'(spacing)) begin
            fail($sformatf(
                 "scrub slots %0d cycles apart, expected %0d", cycle - last_scrub_cycle, spacing));
          end
        end
      end
      scrubs_long += 32'(maint_long);
      last_scrub_cycle = cycle;
      scrub_seq++;
    end else begin
      if (maint_long) fail("long flag on a command or switch slot");
      if (ref_model.requests.size() == 0) begin
        fail($sformatf("unexpected maintenance slot table %0d op %0d", slot.table_id, slot.op));
      end else begin
        expect_slot = ref_model.requests.pop_front();
        mark = request_marks.pop_front();
        if (slot.op != expect_slot.op || slot.table_id != expect_slot.table_id
            || slot.done || slot.ecc_single || slot.ecc_double
            || (slot.table_id != TBL_BANK && (slot.stage != expect_slot.stage
            || slot.index != expect_slot.index))) begin
          fail($sformatf(
               "slot op %0d table %0d stage %0d index 0x%05x, expected %0d %0d %0d 0x%05x",
               slot.op,
               slot.table_id,
               slot.stage,
               slot.index,
               expect_slot.op,
               expect_slot.table_id,
               expect_slot.stage,
               expect_slot.index
               ));
        end
        if (slot.op == MOP_WRITE && slot.table_id != TBL_BANK && slot.data != expect_slot.data)
        begin
          fail("write slot data differs from TBL_WDATA");
        end
        if (scrub_seq - mark > 1) begin
          fail($sformatf("%0d scrub slots overtook a request", scrub_seq - mark - 1));
        end
      end
    end

    // what the owning unit does
    key = {slot.table_id, slot.stage, slot.index};
    result.done = 1'b1;
    if (slot.table_id == TBL_BANK) begin
      bank_toggle_cycle = cycle + RX_LAT;
    end else if (slot.op == MOP_WRITE) begin
      table_memory[key] = slot.data;
    end else if (slot.op == MOP_READ) begin
      result.data = table_memory.exists(key) ? table_memory[key] : '0;
      if (rng.chance(ecc_flag_pct)) begin
        result.ecc_single = rng.chance(50);
        result.ecc_double = !result.ecc_single || rng.chance(20);
        reads_with_ecc++;
      end
    end
    if (slot.op != MOP_SCRUB && slot.table_id != TBL_BANK && rng.chance(unowned_pct)) begin
      result.done = 1'b0;
      unowned_returns++;
    end
    item.cycle = cycle + RETURN_LAT;
    item.slot  = result;
    returns.push_back(item);
  endfunction

  // ===========================================================================
  // Sequencer
  // ===========================================================================
  int                             wait_count;
  frame_events_t                  pulse_events_value;
  ecc_event_t    [  NUM_RAMS-1:0] pulse_ecc_value;
  logic          [NUM_STAGES-1:0] pulse_stage_value  [4];
  bit                             pulse_now;
  int unsigned                    ops_issued;
  bit                             random_on;
  longint                         walk_target;

  function automatic void random_write();
    int                 pick;
    int unsigned        addr;
    logic        [31:0] data;
    logic        [ 3:0] strb;
    pick = int'(rng.below(100));
    data = 32'(rng.next());
    strb = 4'hF;
    if (pick < 8) begin
      addr = R_CTRL;
      data = 32'(rng.below(8));
    end else if (pick < 14) begin
      addr = R_IRQ_ENABLE;
    end else if (pick < 20) begin
      addr = rng.chance(50) ? R_IRQ_STATUS : R_ECC_UNCORR;
    end else if (pick < 24) begin
      addr = R_SCRUB_INTERVAL;
      data = rng.chance(80) ? 32'(16 + rng.below(48)) : 32'(rng.below(16));
    end else if (pick < 27) begin
      addr = R_COUNTER_CLEAR;
      data = 32'(rng.below(2));
    end else if (pick < 31) begin
      addr = R_BANK_SWITCH;
      data = 32'(rng.below(2));
    end else if (pick < 42) begin
      addr = R_TBL_INDEX;
      data = rng.chance(50) ? 32'(rng.below(64)) : 32'(rng.below(1 << 17));
    end else if (pick < 52) begin
      addr = R_TBL_WDATA + 4 * rng.below(TBL_WORDS);
    end else if (pick < 66) begin
      addr = R_TBL_CMD;
      data = {
        21'd0,
        3'(rng.below(rng.chance(90) ? NUM_STAGES : 8)),
        4'(rng.chance(90) ? rng.below(7) : rng.below(16)),
        2'd0,
        2'(rng.chance(95) ? rng.below(2) : rng.below(4))
      };
    end else if (pick < 74) begin
      addr = rng.chance(50) ? U_RUNT + 4 * rng.below(2) : U_STAGE_CTRL;
    end else if (pick < 78) begin
      addr = U_PG_KEY + 4 * rng.below(2);
    end else if (pick < 86) begin
      addr = random_mapped_addr();
    end else if (pick < 93) begin
      addr = 32'(rng.below(1 << 16));
    end else begin
      addr = random_mapped_addr();
      strb = 4'(rng.below(15));
    end
    if (rng.chance(5)) addr = addr | rng.below(4);
    queue_op(1'b1, 16'(addr), data, strb);
  endfunction

  function automatic int unsigned random_mapped_addr();
    int pick;
    pick = int'(rng.below(8));
    case (pick)
      0: return 4 * rng.below(10);
      1: return R_TBL_CMD + 4 * rng.below(3);
      2: return R_TBL_WDATA + 4 * rng.below(TBL_WORDS);
      3: return R_TBL_RDATA + 4 * rng.below(TBL_WORDS);
      4: return R_COUNTERS + 4 * rng.below(FRAME_COUNTERS);
      5: return R_STAGE_COUNTERS + 4 * rng.below(4 * NUM_STAGES);
      6: return random_log_addr(1'b1);
      default: return U_RUNT + 4 * rng.below(2);
    endcase
  endfunction

  // A word of the error log page. Mapped words belong to the RAMs of present
  // stages and RAM 30, and unmapped ones to absent stages and RAM 31.
  function automatic int unsigned random_log_addr(input bit mapped);
    int unsigned word;
    if (mapped) begin
      word = rng.below(4 * (LOG_STAGE_RAMS + 1));
      if (word >= 4 * LOG_STAGE_RAMS) word += 4 * (LOG_RAM_FLOW - LOG_STAGE_RAMS);
    end else begin
      word = 4 * LOG_STAGE_RAMS + rng.below(4 * (LOG_RAM_FLOW - LOG_STAGE_RAMS) + 4);
      if (word >= 4 * LOG_RAM_FLOW) word += 4;
    end
    return R_ECC_LOG + 4 * word;
  endfunction

  // Words after the present stages' counters, up to the error log page
  localparam int unsigned STAGE_COUNTER_GAP = (R_ECC_LOG - R_STAGE_COUNTERS) / 4 - 4 * NUM_STAGES;

  function automatic int unsigned random_unmapped_addr();
    int pick;
    pick = int'(rng.below(7));
    case (pick)
      0: return 'h0028 + 4 * rng.below(54);
      1: return 'h030C + 4 * rng.below(13);
      2: return 'h0384 + 4 * rng.below(7);
      3: return 'h03E4 + 4 * rng.below(7);
      4: return 'h0850 + 4 * rng.below(12);
      5: return R_STAGE_COUNTERS + 16 * NUM_STAGES + 4 * rng.below(STAGE_COUNTER_GAP);
      default: return random_log_addr(1'b0);
    endcase
  endfunction

  function automatic void random_read();
    int          pick;
    int unsigned addr;
    pick = int'(rng.below(100));
    if (pick < 65) addr = random_mapped_addr();
    else if (pick < 72) addr = R_TBL_STATUS;
    else if (pick < 80) addr = U_PG_KEY + 4 * rng.below(2);
    else if (pick < 90) addr = random_unmapped_addr();
    else addr = rng.below(1 << 16);
    if (rng.chance(5)) addr = addr | rng.below(4);
    queue_op(1'b0, 16'(addr), '0, 4'h0);
  endfunction

  function automatic bit step_blocked(input step_t step);
    case (step.kind)
      ST_IDLE: return !master_idle();
      ST_SWEEP: return ref_model.sweep_busy() || !master_idle();
      ST_TABLE:
      return ref_model.tbl_busy || ref_model.switch_pending || ref_model.requests.size() != 0
          || !master_idle();
      default: return 0;
    endcase
  endfunction

  function automatic void sequencer_step();
    step_t step;
    pulse_now = 0;
    if (wait_count > 0) wait_count--;
    if (random_on) begin
      if (ops_issued < random_ops) begin
        if (write_todo.size() < 2 && rng.chance(50)) begin
          random_write();
          ops_issued++;
        end
        if (read_todo.size() < 2 && rng.chance(50)) begin
          random_read();
          ops_issued++;
        end
      end else if (master_idle()) begin
        random_on = 0;
      end
      return;
    end
    while (steps.size() != 0) begin
      step = steps[0];
      if (wait_count > 0 || scrub_seq < walk_target || step_blocked(step)) return;
      void'(steps.pop_front());
      case (step.kind)
        ST_WRITE: queue_op(1'b1, step.addr, step.data, step.strb, step.count);
        ST_READ:  queue_op(1'b0, step.addr, '0, 4'h0, step.count);
        ST_WAIT:  wait_count = step.count;
        ST_KNOB:  set_knob(int'(step.addr), step.count);
        ST_SPACING: begin
          spacing      = step.count;
          spacing_skip = 2;
        end
        ST_WALK:  walk_target = scrub_seq + longint'(step.count);
        ST_PULSE: begin
          pulse_now = 1;
          pulse_events_value = step.events;
          pulse_ecc_value = '0;
          foreach (pulse_stage_value[k]) pulse_stage_value[k] = '0;
          if (step.ram >= 0) begin
            pulse_ecc_value[step.ram].corrected   = step.corrected;
            pulse_ecc_value[step.ram].uncorrected = step.uncorrected;
            pulse_ecc_value[step.ram].addr        = step.ecc_addr;
            pulse_ecc_value[step.ram].syndrome    = step.syndrome;
          end
          if (step.stage >= 0) pulse_stage_value[step.count][step.stage] = 1'b1;
          return;
        end
        default: begin
        end
      endcase
      if (step.kind == ST_WAIT) return;
    end
  endfunction

  function automatic bit sequence_finished();
    return steps.size() == 0 && !random_on && master_idle() && wait_count == 0
        && scrub_seq >= walk_target;
  endfunction

  `include "tb_csr_programs.svh"

  // ===========================================================================
  // Cycle loop
  // ===========================================================================
  frame_events_t                  events_prev;
  logic          [NUM_STAGES-1:0] em_hit_prev;
  logic          [NUM_STAGES-1:0] em_miss_prev;
  logic          [NUM_STAGES-1:0] tcm_hit_prev;
  logic          [NUM_STAGES-1:0] tcm_miss_prev;
  ecc_event_t                     ecc_prev        [NUM_RAMS];
  rb_rsp_t                        unit_rsp;
  bit                             reset_prev;
  int                             reset_count;
  longint                         next_reset;
  int unsigned                    resets_done;
  int                             requests_before;

  function automatic void check_outputs();
    if (ctrl != global_ctrl_t'(ref_model.ctrl)) begin
      fail($sformatf("o_ctrl %b, expected %b", ctrl, ref_model.ctrl));
    end
    if (irq != ref_model.irq) fail($sformatf("o_irq %0d, expected %0d", irq, ref_model.irq));
    if (switch_pending != ref_model.switch_pending) begin
      fail($sformatf("o_switch_pending %0d, expected %0d", switch_pending, ref_model.switch_pending
           ));
    end
    if (sweep_active != ref_model.sweep_busy()) begin
      fail($sformatf("o_sweep_active %0d, expected %0d", sweep_active, ref_model.sweep_busy()));
    end
    if (sweep_active && int'(sweep_addr) != int'(ref_model.cycles_since_reset)) begin
      fail($sformatf("o_sweep_addr %0d, expected %0d", sweep_addr, ref_model.cycles_since_reset));
    end
  endfunction

  // Register-bus request of this cycle against the master's held accesses
  function automatic void match_request(output bit write_match, output bit read_match);
    write_match = 0;
    read_match  = 0;
    if (!rb_req_top.valid) return;
    if (rb_req_top.addr[1:0] != 2'b00) fail("unaligned register-bus address");
    if (rb_req_top.write) begin
      if (write_wait.size() == 0 || write_wait[0].matched || !sent_on_bus(write_wait[0])) begin
        fail($sformatf("register-bus write 0x%04x without a held write", rb_req_top.addr));
      end else if (rb_req_top.addr != write_wait[0].addr || rb_req_top.wdata != write_wait[0].data) begin
        fail($sformatf(
             "register-bus write 0x%04x 0x%08x, expected 0x%04x 0x%08x",
             rb_req_top.addr,
             rb_req_top.wdata,
             write_wait[0].addr,
             write_wait[0].data
             ));
      end else begin
        write_match = 1;
        if (read_wait.size() != 0 && !read_wait[0].matched && sent_on_bus(
                read_wait[0]
            ) && read_wait[0].ready_cycle < write_wait[0].ready_cycle) begin
          fail("write performed ahead of an earlier read");
        end
        if (read_wait.size() != 0 && !read_wait[0].matched && sent_on_bus(
                read_wait[0]
            ) && read_wait[0].ready_cycle == write_wait[0].ready_cycle) begin
          ties_seen++;
        end
      end
    end else begin
      if (read_wait.size() == 0 || read_wait[0].matched || !sent_on_bus(read_wait[0])) begin
        fail($sformatf("register-bus read 0x%04x without a held read", rb_req_top.addr));
      end else if (rb_req_top.addr != read_wait[0].addr) begin
        fail($sformatf(
             "register-bus read 0x%04x, expected 0x%04x", rb_req_top.addr, read_wait[0].addr));
      end else begin
        read_match = 1;
        if (write_wait.size() != 0 && !write_wait[0].matched && sent_on_bus(
                write_wait[0]
            ) && write_wait[0].ready_cycle <= read_wait[0].ready_cycle) begin
          fail("read performed ahead of a write that was ready first or in the same cycle");
        end
      end
    end
  endfunction

  function automatic void drive_events();
    frame_events_t value;
    ecc_event_t [NUM_RAMS-1:0] ecc_value;
    logic [NUM_STAGES-1:0] stage_value[4];
    value     = '0;
    ecc_value = '0;
    foreach (stage_value[k]) stage_value[k] = '0;
    if (pulse_now) begin
      value     = pulse_events_value;
      ecc_value = pulse_ecc_value;
      foreach (stage_value[k]) stage_value[k] = pulse_stage_value[k];
    end else if (event_pct > 0) begin
      for (int i = 0; i < $bits(frame_events_t); i++) begin
        value[i] = rng.chance(event_pct);
      end
      foreach (stage_value[k]) begin
        for (int s = 0; s < NUM_STAGES; s++) stage_value[k][s] = rng.chance(event_pct);
      end
      for (int r = 0; r < NUM_RAMS; r++) begin
        if (rng.below(1000) < 32'(ecc_pct)) begin
          ecc_value[r].corrected   = rng.chance(70);
          ecc_value[r].uncorrected = !ecc_value[r].corrected || rng.chance(5);
          ecc_value[r].addr        = 16'(rng.next());
          ecc_value[r].syndrome    = 10'(rng.next());
        end
      end
    end
    events   <= value;
    ecc      <= ecc_value;
    em_hit   <= stage_value[0];
    em_miss  <= stage_value[1];
    tcm_hit  <= stage_value[2];
    tcm_miss <= stage_value[3];
  endfunction

  function automatic void drive_master();
    awvalid <= write_busy && !aw_done && write_now.delay_addr == 0;
    awaddr  <= write_now.addr;
    wvalid  <= write_busy && !w_done && write_now.delay_data == 0;
    wdata   <= write_now.data;
    wstrb   <= write_now.strb;
    arvalid <= read_busy && !ar_done && read_now.delay_addr == 0;
    araddr  <= read_now.addr;
    bready  <= rng.chance(ready_pct);
    rready  <= rng.chance(ready_pct);
  endfunction

  function automatic void drive_header_path();
    return_t item;
    if (returns.size() != 0 && returns[0].cycle == cycle + 1) begin
      item = returns.pop_front();
      maint_done   <= 1'b1;
      maint_result <= item.slot;
      if (item.slot.op != MOP_SCRUB && item.slot.table_id != TBL_BANK) commands_returned++;
    end else begin
      maint_done   <= 1'b0;
      maint_result <= '0;
    end
    if (bank_toggle_cycle == cycle + 1) active_bank <= !active_bank;
    maint_wait = maint_valid && !maint_ready ? maint_wait + 1 : 0;
    maint_ready_en <= rng.chance(maint_ready_pct) || maint_wait >= 16;
  endfunction

  function automatic void reset_environment();
    returns.delete();
    table_memory.delete();
    request_marks.delete();
    bank_toggle_cycle = -1;
    scrub_seq         = 0;
    walk_target       = 0;
    last_scrub_cycle  = -1;
    unit_runt         = 14'(RUNT_RESET);
    unit_giant        = 14'(GIANT_RESET);
    unit_stage_enable = 1'b0;
    unit_pg_key       = '0;
    events_prev       = '0;
    em_hit_prev       = '0;
    em_miss_prev      = '0;
    tcm_hit_prev      = '0;
    tcm_miss_prev     = '0;
    foreach (ecc_prev[r]) ecc_prev[r] = '0;
  endfunction

  always @(posedge clk) begin
    bit       write_match;
    bit       read_match;
    ref_rsp_t expect_rsp;
    cycle++;
    if (cycle > longint'(cycle_limit)) begin
      $display("ERROR cycle %0d: watchdog, test did not finish", cycle);
      $fatal(1, "watchdog");
    end

    if (!rst_n) begin
      // Outputs that must be low from the first reset edge
      if (reset_prev && (awready || wready || arready || bvalid || rvalid || irq || maint_valid))
      begin
        fail("ready or valid high during reset");
      end
      ref_model.reset();
      master_reset();
      reset_environment();
      active_bank <= 1'b0;
      maint_done <= 1'b0;
      maint_result <= '0;
      maint_ready_en <= 1'b0;
      events <= '0;
      ecc <= '0;
      em_hit <= '0;
      em_miss <= '0;
      tcm_hit <= '0;
      tcm_miss <= '0;
      rb_rsp <= '0;
      rb_req_top <= '0;
      rb_rsp_unit <= '0;
      bready <= 1'b0;
      rready <= 1'b0;
      // Access in the first cycle after reset
      if (reset_count == 1) begin
        sequencer_step();
        if (!write_busy && write_todo.size() != 0) begin
          write_now            = write_todo.pop_front();
          write_now.delay_addr = 0;
          write_now.delay_data = 0;
          write_busy           = 1;
          aw_done              = 0;
          w_done               = 0;
          first_cycle_accesses++;
        end
        if (!read_busy && read_todo.size() != 0) begin
          read_now = read_todo.pop_front();
          read_now.delay_addr = 0;
          read_busy = 1;
          ar_done = 0;
          first_cycle_accesses++;
        end
      end
      awvalid <= write_busy && reset_count == 1;
      awaddr  <= write_now.addr;
      wvalid  <= write_busy && reset_count == 1;
      wdata   <= write_now.data;
      wstrb   <= write_now.strb;
      arvalid <= read_busy && reset_count == 1;
      araddr  <= read_now.addr;
      reset_prev = 1;
    end else begin
      reset_prev = 0;
      if (ref_model.cycles_since_reset == 0 && (awready || wready || arready || bvalid
          || rvalid || irq || maint_valid)) begin
        fail("ready or valid high in the first cycle after reset");
      end
      check_outputs();

      // Register bus and model
      match_request(write_match, read_match);
      requests_before = ref_model.requests.size();
      expect_rsp = ref_model.step(
        rb_req_top.valid,
        rb_req_top.write,
        int'(rb_req_top.addr),
        rb_req_top.wdata,
        active_bank,
        events_prev,
        em_hit_prev,
        em_miss_prev,
        tcm_hit_prev,
        tcm_miss_prev,
        ecc_prev,
        maint_done,
        maint_result
      );
      if (ref_model.requests.size() > requests_before) request_marks.push_back(scrub_seq);
      if (write_match) begin
        write_wait[0].matched    = 1;
        write_wait[0].expect_rsp = expect_rsp;
      end
      if (read_match) begin
        read_wait[0].matched    = 1;
        read_wait[0].expect_rsp = expect_rsp;
      end
      unit_rsp = unit_answer(rb_req_top);
      rb_req_top <= rb_req;
      rb_rsp_unit <= unit_rsp;
      rb_rsp <= rb_rsp_unit;

      // Responses
      if (bvalid && bready) check_write_response();
      if (rvalid && rready) check_read_response();

      // Header path
      if (maint_valid && maint_ready) take_slot();
      drive_header_path();

      // Events of this cycle are seen by the model at the next edge
      events_prev   = events;
      em_hit_prev   = em_hit;
      em_miss_prev  = em_miss;
      tcm_hit_prev  = tcm_hit;
      tcm_miss_prev = tcm_miss;
      foreach (ecc_prev[r]) ecc_prev[r] = ecc[r];

      master_step();
      sequencer_step();
      drive_events();
      drive_master();
    end

    // Reset generator
    if (reset_count > 0) begin
      reset_count--;
      rst_n <= (reset_count == 0);
      if (reset_count == 0) resets_done++;
    end else if (mode == MODE_RESET && random_on && cycle >= next_reset) begin
      reset_count = 1 + int'(rng.below(4));
      rst_n <= 1'b0;
      // Some resets fall inside the sweep of the previous one
      next_reset = cycle + longint'(reset_count) + 1 +
          (rng.chance(25) ? longint'(rng.below(SWEEP_CYCLES)) :
           longint'(SWEEP_CYCLES + rng.below(reset_gap)));
    end
  end

  // ===========================================================================
  // Run
  // ===========================================================================
  initial begin
    if (!$value$plusargs("test=%s", mode_name)) mode_name = "directed";
    case (mode_name)
      "directed": mode = MODE_DIRECTED;
      "random":   mode = MODE_RANDOM;
      "reset":    mode = MODE_RESET;
      "scrub":    mode = MODE_SCRUB;
      default:    $fatal(1, "unknown test %s", mode_name);
    endcase
    rng        = new(run_seed());
    ref_model  = new();
    errors     = 0;
    cycle      = 0;
    reset_prev = 0;
    reset_environment();
    spacing              = 0;
    spacing_skip         = 0;
    walk_target          = 0;
    random_on            = 0;
    ops_issued           = 0;
    wait_count           = 0;
    first_cycle_accesses = 0;
    write_busy           = 0;
    read_busy            = 0;
    write_now            = '{default: '0};
    read_now             = '{default: '0};
    next_reset           = 0;
    resets_done          = 0;

    delay_max            = 0;
    long_delay_pct       = 0;
    ready_pct            = 100;
    event_pct            = 0;
    ecc_pct              = 0;
    maint_ready_pct      = 100;
    unowned_pct          = 0;
    ecc_flag_pct         = 0;
    random_ops           = 0;
    reset_gap            = 30000;

    case (mode)
      MODE_DIRECTED: begin
        cycle_limit = max_cycles(300_000);
        check_header();
        program_directed();
      end
      MODE_RANDOM: begin
        cycle_limit = max_cycles(600_000);
        program_random(40_000);
      end
      MODE_RESET: begin
        cycle_limit = max_cycles(600_000);
        program_random(60_000);
      end
      default: begin
        cycle_limit = max_cycles(3_200_000);
        program_scrub();
      end
    endcase

    // Reset from the first edge, released after a few cycles
    rst_n = 1'b0;
    reset_count = 4;
    awvalid = 1'b0;
    wvalid = 1'b0;
    arvalid = 1'b0;
    bready = 1'b0;
    rready = 1'b0;
    awaddr = '0;
    araddr = '0;
    wdata = '0;
    wstrb = '0;
    events = '0;
    ecc = '0;
    em_hit = '0;
    em_miss = '0;
    tcm_hit = '0;
    tcm_miss = '0;
    rb_rsp = '0;
    rb_req_top = '0;
    rb_rsp_unit = '0;
    maint_done = 1'b0;
    maint_result = '0;
    maint_ready_en = 1'b0;
    active_bank = 1'b0;

    // Wait for the program, then drain
    wait (resets_done > 0);
    forever begin
      @(posedge clk);
      if (sequence_finished()) break;
    end
    repeat (RETURN_LAT + 50) @(posedge clk);
    if (!master_idle()) fail("accesses still outstanding at the end");
    finish();
  end

endmodule
