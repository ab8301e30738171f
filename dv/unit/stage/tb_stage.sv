// =============================================================================
// tb_stage.sv : testbench of one match-action stage against the model
// =============================================================================

module tb_stage;

  import mi_pkg::*;
  import mi_tb_pkg::*;
  import mi_secded_ref_pkg::*;

  parameter int STAGE = 2;

  localparam int LAT = STAGE_LAT;
  localparam int PULSE_LAT = 6;
  localparam int RING = 16;
  localparam int FLOWS = 8;
  localparam int HOT_INDEXES = 4;
  localparam int SAL_SRC_CONT = 4;
  localparam int MD_WORDS = 17;
  localparam int PROG_W = $bits(act_prog_t);
  localparam int ACT_CODE_W = PROG_W + hamming_bits(PROG_W) + 1;
  localparam int SAL_CODE_W = 64 + hamming_bits(64) + 1;
  localparam int MIN_FRAMES = 3000;
  localparam logic [RB_ADDR_W-1:0] PAGE = RB_STAGE + RB_ADDR_W'(STAGE) * RB_STAGE_SZ;
  localparam logic [RB_ADDR_W-1:0] REG_TBL_CMD = 16'h0300;
  localparam logic [RB_ADDR_W-1:0] REG_TBL_INDEX = 16'h0304;
  localparam logic [RB_ADDR_W-1:0] REG_TBL_WDATA = 16'h0340;
  localparam logic [RB_ADDR_W-1:0] REG_TBL_RDATA = 16'h03A0;

  // ===========================================================================
  // Reference model over DPI-C
  // ===========================================================================
  import "DPI-C" function void tb_stage_reset();
  import "DPI-C" function int tb_stage_reg_write(
    input int unsigned addr,
    input int unsigned data
  );
  import "DPI-C" function int tb_stage_reg_read(
    input  int unsigned addr,
    output int unsigned data
  );
  import "DPI-C" function int unsigned tb_stage_em_row(
    input int bank,
    input int unsigned key[4]
  );
  import "DPI-C" function void tb_stage_run(
    input int stage,
    inout int unsigned cont[64],
    input int unsigned md[17],
    output int unsigned dirty_lo,
    output int unsigned dirty_hi,
    output int unsigned ctrl
  );
  import "DPI-C" function void tb_stage_counts(
    input int stage,
    output int unsigned em_hit,
    output int unsigned em_miss,
    output int unsigned tcm_hit,
    output int unsigned tcm_miss
  );

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  hp_slot_t                        slot_in;
  hp_slot_t                        slot_out;
  rb_req_t                         rb_req;
  rb_rsp_t                         rb_rsp;
  logic                            sweep_active;
  logic       [              13:0] sweep_addr;
  ecc_event_t [RAMS_PER_STAGE-1:0] ecc;
  logic                            em_hit;
  logic                            em_miss;
  logic                            tcm_hit;
  logic                            tcm_miss;

  mi_stage #(
      .STAGE(STAGE)
  ) u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_slot        (slot_in),
      .o_slot        (slot_out),
      .i_rb_req      (rb_req),
      .o_rb_rsp      (rb_rsp),
      .i_sweep_active(sweep_active),
      .i_sweep_addr  (sweep_addr),
      .o_ecc         (ecc),
      .o_em_hit      (em_hit),
      .o_em_miss     (em_miss),
      .o_tcm_hit     (tcm_hit),
      .o_tcm_miss    (tcm_miss)
  );

  // ===========================================================================
  // Run state
  // ===========================================================================
  typedef enum int {
    CHECK_NONE,
    CHECK_KIND,
    CHECK_ALL,
    CHECK_ALL_BUT_DATA,
    CHECK_ALL_BUT_FLAGS
  } check_e;

  typedef struct {
    check_e     check;
    hp_slot_t   slot;
    logic [3:0] pulses;
  } expect_t;

  mi_tb_random                 rng;
  int unsigned                 errors;
  int unsigned                 cycle;
  int unsigned                 frames;
  int unsigned                 active_frames;
  int unsigned                 maint_checked;
  int unsigned                 rb_checked;
  int unsigned                 resets;
  int unsigned                 lookups_hit     [          4];
  expect_t                     ring            [       RING];
  logic        [          3:0] pulse_ring      [       RING];

  // Current configuration, as written to both sides
  logic                        stage_enable;
  logic        [         31:0] em_sel_word;
  logic        [         31:0] em_mask_word    [          4];
  logic        [         31:0] tcm_sel_word;
  logic        [         31:0] tcm_mask_word   [          4];
  logic        [   CONT_W-1:0] flow_word       [      FLOWS] [4];
  logic        [SAL_IDX_W-1:0] hot_index       [HOT_INDEXES];
  logic        [ACT_NUM_W-1:0] default_action;

  // Register bus expectation for the next cycle
  bit                          rb_expect;
  bit                          rb_expect_ack;
  logic        [         31:0] rb_expect_data;
  logic        [         15:0] rb_expect_addr;

  // Error injection bookkeeping
  bit                          act_flipped     [  ACT_PROGS];
  int unsigned                 act_touched     [  ACT_PROGS];
  bit                          sal_flipped     [HOT_INDEXES];
  int unsigned                 sal_touched     [HOT_INDEXES];
  int                          act_dead;
  int unsigned                 act_corrected;
  int unsigned                 act_uncorrected;
  int unsigned                 sal_corrected;

  // ===========================================================================
  // Source space, written from the specification
  // ===========================================================================
  function automatic void md_words(input meta_t meta, input ctrl_t ctrl,
                                   output int unsigned md[MD_WORDS]);
    for (int i = 0; i < MD_WORDS; i++) begin
      md[i] = 0;
    end
    md[0] = {meta.sb.ig_port, meta.sb.eg_port};
    md[1] = 32'(meta.sb.qid);
    md[2] = 32'(meta.sb.enq_depth);
    md[3] = 32'(meta.sb.deq_depth);
    md[4] = 32'(meta.sb.ig_ts[47:32]);
    md[5] = meta.sb.ig_ts[31:0];
    md[6] = 32'(meta.frame_len);
    md[7] = {
      14'd0,
      meta.rx.giant,
      meta.bank,
      meta.prs.final_state,
      meta.len_unknown,
      meta.len_from_ip,
      meta.prs.shim_found,
      meta.prs.parse_err,
      meta.prs.truncated,
      meta.rx.bad_keep,
      meta.rx.runt,
      meta.rx.sb_err
    };
    for (int i = 0; i < NUM_INST; i++) begin
      md[8][i]              = meta.hdr[i].valid;
      md[9+i/4][8*(i%4)+:8] = meta.hdr[i].offset;
    end
    md[13] = meta.shim;
    md[14] = meta.tel0;
    md[15] = meta.tel1;
    md[16] = 32'(ctrl);
  endfunction

  function automatic logic [31:0] source_word(input hp_slot_t slot, input int index);
    int unsigned md[MD_WORDS];
    md_words(slot.meta, slot.ctrl, md);
    if (index < NUM_CONT) return slot.body.hv[index];
    if (index >= 64 && index <= 80) return md[index-64];
    return '0;
  endfunction

  // ===========================================================================
  // Register bus
  // ===========================================================================
  task automatic rb_idle();
    rb_req = '0;
  endtask

  // One request this cycle, answered next cycle; the model answers now
  task automatic rb_issue(input bit write, input logic [15:0] addr, input logic [31:0] data);
    int unsigned value;
    int          resp;
    rb_req.valid   = 1'b1;
    rb_req.write   = write;
    rb_req.addr    = addr;
    rb_req.wdata   = data;
    rb_expect      = 1'b1;
    rb_expect_addr = addr;
    rb_expect_data = '0;
    if (addr[15:8] != PAGE[15:8]) begin
      rb_expect_ack = 1'b0;
    end else if (write) begin
      resp          = tb_stage_reg_write(32'(addr), data);
      rb_expect_ack = (resp == 0);
    end else begin
      resp           = tb_stage_reg_read(32'(addr), value);
      rb_expect_ack  = (resp == 0);
      rb_expect_data = value;
    end
  endtask

  task automatic rb_check();
    if (!rb_expect) begin
      if (rb_rsp != '0) begin
        $display("ERROR cycle %0d: register answer without request", cycle);
        errors++;
      end
      return;
    end
    rb_checked++;
    if (rb_rsp.ack !== rb_expect_ack || rb_rsp.err !== 1'b0 ||
        (rb_expect_ack && rb_rsp.rdata !== rb_expect_data) ||
        (!rb_expect_ack && rb_rsp.rdata !== '0)) begin
      $display("ERROR cycle %0d: register %h answer ack %b err %b data %h, expected ack %b data %h",
               cycle, rb_expect_addr, rb_rsp.ack, rb_rsp.err, rb_rsp.rdata, rb_expect_ack,
               rb_expect_data);
      errors++;
    end
    rb_expect = 1'b0;
  endtask

  // ===========================================================================
  // Slot checks
  // ===========================================================================
  task automatic check_cycle();
    expect_t    due;
    logic [3:0] pulses;
    hp_slot_t   got;
    hp_slot_t   want;

    due                    = ring[cycle%RING];
    ring[cycle%RING].check = CHECK_NONE;
    pulses                 = {em_hit, em_miss, tcm_hit, tcm_miss};
    if (pulses !== pulse_ring[cycle%RING]) begin
      $display("ERROR cycle %0d: lookup pulses %b, expected %b", cycle, pulses,
               pulse_ring[cycle%RING]);
      errors++;
    end
    pulse_ring[cycle%RING] = '0;

    if (ecc[RAM_ACT].corrected) act_corrected++;
    if (ecc[RAM_ACT].uncorrected) act_uncorrected++;
    if (ecc[RAM_SAL].corrected) sal_corrected++;
    if (ecc[RAM_SAL].uncorrected) begin
      $display("ERROR cycle %0d: uncorrected stateful ALU error without a double flip", cycle);
      errors++;
    end
    if (ecc[RAM_ACT].uncorrected && (act_dead < 0 || ecc[RAM_ACT].addr != 16'(act_dead))) begin
      $display("ERROR cycle %0d: uncorrected program error at %0d", cycle, ecc[RAM_ACT].addr);
      errors++;
    end

    if (due.check == CHECK_NONE) begin
      if (slot_out.kind !== SLOT_EMPTY) begin
        $display("ERROR cycle %0d: slot of kind %0d out, none expected", cycle, slot_out.kind);
        errors++;
      end
      return;
    end
    got  = slot_out;
    want = due.slot;
    if (due.check == CHECK_KIND) begin
      if (got.kind !== want.kind) begin
        $display("ERROR cycle %0d: slot kind %0d, expected %0d", cycle, got.kind, want.kind);
        errors++;
      end
      return;
    end
    if (due.check == CHECK_ALL_BUT_DATA) begin
      got.body.maint.req.data  = '0;
      want.body.maint.req.data = '0;
    end
    if (due.check == CHECK_ALL_BUT_FLAGS) begin
      got.body.maint.req.ecc_single = want.body.maint.req.ecc_single;
      got.body.maint.req.ecc_double = want.body.maint.req.ecc_double;
    end
    if (got !== want) begin
      errors++;
      $display("ERROR cycle %0d: slot kind %0d differs", cycle, want.kind);
      for (int c = 0; c < NUM_CONT; c++) begin
        if (got.body.hv[c] !== want.body.hv[c]) begin
          $display("  container %0d: %h, expected %h", c, got.body.hv[c], want.body.hv[c]);
        end
      end
      if (got.dirty !== want.dirty) $display("  dirty %h, expected %h", got.dirty, want.dirty);
      if (got.ctrl !== want.ctrl) $display("  ctrl %h, expected %h", got.ctrl, want.ctrl);
      if (got.body.maint.req !== want.body.maint.req) begin
        $display("  maint op %0d table %0d index %0d done %b flags %b%b, expected done %b",
                 got.body.maint.req.op, got.body.maint.req.table_id, got.body.maint.req.index,
                 got.body.maint.req.done, got.body.maint.req.ecc_single,
                 got.body.maint.req.ecc_double, want.body.maint.req.done);
        for (int w = 0; w < MAINT_WORDS; w++) begin
          if (got.body.maint.req.data[32*w+:32] !== want.body.maint.req.data[32*w+:32]) begin
            $display("  word %0d: %h, expected %h", w, got.body.maint.req.data[32*w+:32],
                     want.body.maint.req.data[32*w+:32]);
          end
        end
      end
      if (got.meta !== want.meta) $display("  meta changed");
    end else if (want.kind == SLOT_MAINT) begin
      maint_checked++;
    end
  endtask

  // ===========================================================================
  // Slots
  // ===========================================================================
  function automatic hp_slot_t empty_slot();
    hp_slot_t slot;
    slot      = hp_slot_t'(rng.bits($bits(hp_slot_t)));
    slot.kind = SLOT_EMPTY;
    return slot;
  endfunction

  function automatic hp_slot_t frame_slot(input bit skip);
    hp_slot_t slot;
    int       flow;
    slot      = hp_slot_t'(rng.bits($bits(hp_slot_t)));
    slot.kind = SLOT_FRAME;
    flow      = int'(rng.below(FLOWS));
    for (int k = 0; k < 4; k++) begin
      slot.body.hv[k] = flow_word[flow][k];
    end
    slot.body.hv[SAL_SRC_CONT] = rng.chance(90) ? 32'(hot_index[rng.below(HOT_INDEXES)]) :
        slot.body.hv[4];
    for (int c = 5; c < NUM_CONT; c++) begin
      if (rng.chance(30)) slot.body.hv[c] = 32'(rng.below(8));
    end
    slot.meta.rx            = '0;
    slot.meta.prs.truncated = 1'b0;
    slot.meta.prs.parse_err = 1'b0;
    if (skip) begin
      case (rng.below(
          3
      ))
        0:       slot.meta.rx = rx_flags_t'(4'(1 + rng.below(15)));
        1:       slot.meta.prs.truncated = 1'b1;
        default: slot.meta.prs.parse_err = 1'b1;
      endcase
    end
    return slot;
  endfunction

  function automatic hp_slot_t maint_slot(input maint_op_e op, input table_e table_id,
                                          input int stage, input int index,
                                          input logic [MAINT_DATA_W-1:0] data);
    hp_slot_t slot;
    slot                           = hp_slot_t'(rng.bits($bits(hp_slot_t)));
    slot.kind                      = SLOT_MAINT;
    slot.body.maint.req.op         = op;
    slot.body.maint.req.table_id   = table_id;
    slot.body.maint.req.stage      = 3'(stage);
    slot.body.maint.req.index      = MAINT_IDX_W'(index);
    slot.body.maint.req.data       = data;
    slot.body.maint.req.done       = 1'b0;
    slot.body.maint.req.ecc_single = 1'b0;
    slot.body.maint.req.ecc_double = 1'b0;
    return slot;
  endfunction

  // The model takes a table command through its own registers
  function automatic logic [MAINT_DATA_W-1:0] model_table(input maint_t maint);
    logic        [MAINT_DATA_W-1:0] rdata;
    int unsigned                    word;
    rdata = '0;
    for (int w = 0; w < MAINT_WORDS; w++) begin
      void'(tb_stage_reg_write(32'(REG_TBL_WDATA) + 4 * w, maint.data[32*w+:32]));
    end
    void'(tb_stage_reg_write(32'(REG_TBL_INDEX), 32'(maint.index)));
    void'(tb_stage_reg_write(
        32'(REG_TBL_CMD), 32'(maint.op) | (32'(maint.table_id) << 4) | (32'(maint.stage) << 8)
    ));
    if (maint.op == MOP_READ) begin
      for (int w = 0; w < MAINT_WORDS; w++) begin
        void'(tb_stage_reg_read(32'(REG_TBL_RDATA) + 4 * w, word));
        rdata[32*w+:32] = word;
      end
    end
    return rdata;
  endfunction

  // Drives one slot into the stage this cycle and records what must leave
  task automatic issue(input hp_slot_t slot);
    expect_t     want;
    int unsigned cont        [      64];
    int unsigned md          [MD_WORDS];
    int unsigned dirty_lo;
    int unsigned dirty_hi;
    int unsigned ctrl_word;
    int unsigned count_before[       4];
    int unsigned count_after [       4];
    bit          skip;

    slot_in     = slot;
    want.check  = CHECK_ALL;
    want.slot   = slot;
    want.pulses = '0;

    if (slot.kind == SLOT_EMPTY) begin
      want.check = CHECK_NONE;
    end else if (slot.kind == SLOT_FRAME) begin
      frames++;
      skip = (slot.meta.rx != '0) || slot.meta.prs.truncated || slot.meta.prs.parse_err;
      if (stage_enable && !skip) begin
        active_frames++;
        for (int c = 0; c < 64; c++) begin
          cont[c] = (c < NUM_CONT) ? slot.body.hv[c] : 0;
        end
        md_words(slot.meta, slot.ctrl, md);
        tb_stage_counts(STAGE, count_before[0], count_before[1], count_before[2], count_before[3]);
        tb_stage_run(STAGE, cont, md, dirty_lo, dirty_hi, ctrl_word);
        tb_stage_counts(STAGE, count_after[0], count_after[1], count_after[2], count_after[3]);
        for (int c = 0; c < NUM_CONT; c++) begin
          want.slot.body.hv[c] = cont[c];
        end
        want.slot.dirty = slot.dirty | NUM_CONT'({dirty_hi, dirty_lo});
        want.slot.ctrl  = ctrl_t'(ctrl_word[CTRL_W-1:0]);
        for (int k = 0; k < 4; k++) begin
          want.pulses[3-k] = (count_after[k] != count_before[k]);
          lookups_hit[k] += int'(want.pulses[3-k]);
        end
      end
    end else if (32'(slot.body.maint.req.stage) == STAGE &&
                 slot.body.maint.req.table_id inside {TBL_EM, TBL_TCM, TBL_TCM_RES, TBL_ACT, TBL_SAL}) begin
      want.slot.body.maint.req.done = 1'b1;
      // single flips are injected into these two, so their flags are free
      if (slot.body.maint.req.table_id inside {TBL_ACT, TBL_SAL} && slot.body.maint.req.op != MOP_WRITE) begin
        want.check = CHECK_ALL_BUT_FLAGS;
      end
      // a write or a scrub leaves a clean word once it has landed
      if (slot.body.maint.req.table_id == TBL_ACT && slot.body.maint.req.op != MOP_READ) begin
        act_flipped[slot.body.maint.req.index[ACT_IDX_W-1:0]] = 1'b0;
        act_touched[slot.body.maint.req.index[ACT_IDX_W-1:0]] = cycle;
      end
      for (int h = 0; h < HOT_INDEXES; h++) begin
        if (slot.body.maint.req.table_id == TBL_SAL && slot.body.maint.req.op != MOP_READ &&
            slot.body.maint.req.index[SAL_IDX_W-1:0] == hot_index[h]) begin
          sal_flipped[h] = 1'b0;
          sal_touched[h] = cycle;
        end
      end
      if (slot.body.maint.req.op == MOP_SCRUB) begin
        if (slot.body.maint.req.table_id inside {TBL_EM, TBL_TCM_RES}) begin
          want.check = CHECK_ALL_BUT_DATA;
        end
      end else begin
        want.slot.body.maint.req.data = model_table(slot.body.maint.req);
        if (slot.body.maint.req.op == MOP_WRITE) begin
          want.slot.body.maint.req.data = slot.body.maint.req.data;
        end
      end
    end
    ring[(cycle+LAT)%RING]             = want;
    pulse_ring[(cycle+PULSE_LAT)%RING] = want.pulses;
  endtask

  task automatic next_cycle();
    @(negedge clk);
    cycle++;
    check_cycle();
    rb_check();
    slot_in = empty_slot();
    rb_idle();
  endtask

  task automatic drain();
    repeat (LAT + 2) next_cycle();
  endtask

  // ===========================================================================
  // Configuration
  // ===========================================================================
  task automatic write_reg(input int offset, input logic [31:0] data);
    next_cycle();
    rb_issue(1'b1, PAGE + 16'(offset), data);
  endtask

  task automatic read_reg(input logic [15:0] addr);
    next_cycle();
    rb_issue(1'b0, addr, '0);
  endtask

  // Source word k of a flow's key; flows differ only in containers 0 to 3
  function automatic logic [31:0] flow_key_word(input int flow, input logic [31:0] sel_word,
                                                input int k);
    int sel;
    sel = int'(sel_word[8*k+:7]);
    return (sel < 4) ? flow_word[flow][sel] : 32'd0;
  endfunction

  task automatic configure(input bit enable);
    logic [31:0] value;

    drain();
    stage_enable = enable;
    write_reg('h00, {31'(rng.next()), enable});

    // keys from containers 0 to 3, masks mostly open
    em_sel_word  = '0;
    tcm_sel_word = '0;
    for (int k = 0; k < 4; k++) begin
      em_sel_word[8*k+:7]  = 7'(rng.below(4));
      tcm_sel_word[8*k+:7] = rng.chance(85) ? 7'(rng.below(4)) : 7'(81 + rng.below(40));
    end
    write_reg('h04, em_sel_word | 32'h8080_8080);
    write_reg('h18, tcm_sel_word);
    for (int k = 0; k < 4; k++) begin
      em_mask_word[k] = rng.chance(70) ? 32'hFFFF_FFFF : 32'(rng.next());
      write_reg('h08 + 4 * k, em_mask_word[k]);
      tcm_mask_word[k] = rng.chance(50) ? 32'hFFFF_0000 : 32'(rng.next());
      write_reg('h1C + 4 * k, tcm_mask_word[k]);
    end

    // stateful ALU index from container 4 most of the time
    value      = 32'(rng.next());
    value[6:0] = rng.chance(85) ? 7'(SAL_SRC_CONT) : 7'(rng.below(128));
    write_reg('h2C, value);
    default_action = ACT_NUM_W'(rng.below(32));
    write_reg('h30, {27'(rng.next()), default_action});
    for (int k = 0; k < 4; k++) begin
      write_reg('h34 + 4 * k, 32'(rng.next()));
    end
    for (int i = 0; i < 2 * SAL_INSTRS; i++) begin
      write_reg('h80 + 4 * i, 32'(rng.next()));
    end

    // every word of the page, misaligned addresses and another stage's page
    for (int offset = 0; offset < int'(RB_STAGE_SZ); offset += 4) begin
      read_reg(PAGE + 16'(offset));
    end
    read_reg(PAGE + 16'h0002);
    read_reg(PAGE + 16'h0031);
    read_reg(PAGE ^ 16'h0100);
    next_cycle();
    write_reg('h44, 32'hFFFF_FFFF);
    read_reg(PAGE + 16'h0044);
    next_cycle();
  endtask

  // ===========================================================================
  // Tables
  // ===========================================================================
  function automatic logic [31:0] random_op();
    logic [31:0] op;
    op      = 32'(rng.next());
    op[3:0] = rng.chance(85) ? 4'(1 + rng.below(9)) : 4'(rng.below(16));
    if (rng.chance(80)) op[9:4] = 6'(rng.below(16));
    // operands: sources biased to the filled part of the space
    for (int b = 10; b <= 19; b += 9) begin
      if (op[b+7+:2] == 2'd0 && rng.chance(60)) begin
        op[b+:7] = rng.chance(50) ? 7'(rng.below(16)) : 7'(64 + rng.below(17));
      end
    end
    case (rng.below(
        6
    ))
      0, 1:    op[31:28] = 4'd0;
      2:       op[31:28] = 4'd1;
      3:       op[31:28] = 4'd2;
      4:       op[31:28] = 4'(8 + rng.below(8));
      default: op[31:28] = 4'(rng.below(16));
    endcase
    return op;
  endfunction

  function automatic logic [MAINT_DATA_W-1:0] random_program();
    logic [MAINT_DATA_W-1:0] data;
    data = '0;
    for (int i = 0; i < NUM_OPS; i++) begin
      data[32*i+:32] = rng.chance(25) ? 32'd0 : random_op();
    end
    data[32*16+:32] = 32'(rng.below(16));
    return data;
  endfunction

  function automatic hp_slot_t em_write_slot(input int flow);
    logic        [MAINT_DATA_W-1:0] data;
    int unsigned                    key  [4];
    int                             bank;
    int unsigned                    row;
    int                             way;
    data = '0;
    for (int k = 0; k < 4; k++) begin
      // key word 0 holds key bits 31:0, which is source word 3
      key[k]             = flow_key_word(flow, em_sel_word, 3 - k) & em_mask_word[k];
      data[32*k+:32]     = key[k];
      data[32*(4+k)+:32] = 32'(rng.next());
    end
    data[32*8+:32] = {rng.chance(90), 26'd0, 5'(rng.below(32))};
    bank           = int'(rng.below(2));
    row            = tb_stage_em_row(bank, key);
    way            = int'(rng.below(EM_WAYS));
    return maint_slot(MOP_WRITE, TBL_EM, STAGE, (bank << 16) | int'(row << 7) | way, data);
  endfunction

  function automatic hp_slot_t tcm_write_slot(input int entry, input int valid_pct);
    logic [MAINT_DATA_W-1:0] data;
    int                      flow;
    data = '0;
    flow = int'(rng.below(FLOWS));
    for (int k = 0; k < 4; k++) begin
      data[32*k+:32]     = flow_key_word(flow, tcm_sel_word, 3 - k) & tcm_mask_word[k];
      data[32*(4+k)+:32] = rng.chance(50) ? 32'(rng.next()) : 32'h0000_FFFF;
    end
    data[32*8+:32] = {rng.chance(valid_pct), 31'd0};
    return maint_slot(MOP_WRITE, TBL_TCM, STAGE, entry, data);
  endfunction

  function automatic hp_slot_t tcm_result_slot(input int entry);
    logic [MAINT_DATA_W-1:0] data;
    data = '0;
    for (int k = 0; k < 4; k++) begin
      data[32*k+:32] = 32'(rng.next());
    end
    data[32*4+:32] = 32'(rng.below(32));
    return maint_slot(MOP_WRITE, TBL_TCM_RES, STAGE, entry, data);
  endfunction

  function automatic hp_slot_t sal_write_slot(input int index);
    logic [MAINT_DATA_W-1:0] data;
    data       = '0;
    data[63:0] = rng.chance(50) ? 64'(rng.below(8)) : 64'(rng.next());
    return maint_slot(MOP_WRITE, TBL_SAL, STAGE, index, data);
  endfunction

  task automatic issue_long(input hp_slot_t slot);
    next_cycle();
    issue(slot);
    next_cycle();
    next_cycle();
  endtask

  task automatic load_tables(input int tcm_valid_pct);
    for (int p = 0; p < ACT_PROGS; p++) begin
      if (p != act_dead) begin
        next_cycle();
        issue(maint_slot(MOP_WRITE, TBL_ACT, STAGE, p, random_program()));
        act_flipped[p] = 1'b0;
      end
    end
    for (int e = 0; e < TCM_ENTRIES; e++) begin
      next_cycle();
      issue(tcm_write_slot(e, tcm_valid_pct));
      next_cycle();
      issue(tcm_result_slot(e));
    end
    for (int f = 0; f < FLOWS; f++) begin
      if (rng.chance(40)) begin
        next_cycle();
        issue(em_write_slot(f));
      end
    end
    for (int h = 0; h < HOT_INDEXES; h++) begin
      next_cycle();
      issue(sal_write_slot(int'(hot_index[h])));
    end
  endtask

  // ===========================================================================
  // Traffic
  // ===========================================================================
  function automatic int pick_program();
    int p;
    p = int'(rng.below(ACT_PROGS));
    return (p == act_dead) ? (p + 1) % ACT_PROGS : p;
  endfunction

  task automatic traffic(input int unsigned slots);
    int roll;
    int index;
    for (int unsigned n = 0; n < slots; n++) begin
      next_cycle();
      if (rng.chance(3)) begin
        read_reg(PAGE + 16'(4 * rng.below(64)));
      end
      roll = int'(rng.below(100));
      if (roll < 20) begin
        continue;
      end else if (roll < 78) begin
        issue(frame_slot(rng.chance(10)));
      end else begin
        index = int'(hot_index[rng.below(HOT_INDEXES)]);
        case (rng.below(
            14
        ))
          0: issue(maint_slot(MOP_WRITE, TBL_ACT, STAGE, pick_program(), random_program()));
          1: issue(maint_slot(MOP_READ, TBL_ACT, STAGE, pick_program(), '0));
          2: issue(sal_write_slot(index));
          3, 4: issue(maint_slot(MOP_READ, TBL_SAL, STAGE, index, '0));
          5, 6: issue(maint_slot(MOP_SCRUB, TBL_SAL, STAGE, index, '0));
          7: issue_long(maint_slot(MOP_SCRUB, TBL_ACT, STAGE, pick_program(), '0));
          8: issue(em_write_slot(int'(rng.below(FLOWS))));
          9: issue(tcm_write_slot(int'(rng.below(TCM_ENTRIES)), 5));
          10: issue(maint_slot(MOP_READ, TBL_TCM_RES, STAGE, int'(rng.below(TCM_ENTRIES)), '0));
          11:
          issue_long(maint_slot(MOP_SCRUB, TBL_TCM_RES, STAGE, int'(rng.below(TCM_ENTRIES)), '0));
          12: issue(maint_slot(MOP_READ, TBL_TCM, STAGE, int'(rng.below(TCM_ENTRIES)), '0));
          default: begin
            issue(maint_slot(
                  MOP_WRITE,
                  TBL_SAL,
                  (STAGE + 1 + int'(rng.below(
                      5
                  ))) % 6,
                  index,
                  MAINT_DATA_W'(rng.next())
                  ));
          end
        endcase
      end
      maybe_flip();
    end
  endtask

  // Single flips change no result: they are corrected, counted and scrubbed.
  // A word takes one flip until a write or scrub has cleaned it, so two never
  // add up to an uncorrectable word.
  task automatic maybe_flip();
    int p;
    int h;
    int position;
    if (!rng.chance(1)) begin
      return;
    end
    if (rng.chance(50)) begin
      p = pick_program();
      if (act_flipped[p] || cycle < act_touched[p] + LAT + 2) return;
      position = int'(rng.below(ACT_CODE_W));
      u_dut.u_act.u_ram.g_flop.mem[p][position] ^= 1'b1;
      act_flipped[p] = 1'b1;
    end else begin
      h = int'(rng.below(HOT_INDEXES));
      if (sal_flipped[h] || cycle < sal_touched[h] + LAT + 2) return;
      position = int'(rng.below(SAL_CODE_W));
      u_dut.u_sal.u_ram.g_flop.mem[hot_index[h]][position] ^= 1'b1;
      sal_flipped[h] = 1'b1;
    end
  endtask

  // A double flip in the default program: frames on it execute nothing,
  // which the model sees as an empty program
  task automatic kill_default_program();
    hp_slot_t slot;
    int       first;
    int       second;
    drain();
    act_dead = int'(default_action);
    next_cycle();
    issue(maint_slot(MOP_WRITE, TBL_ACT, STAGE, act_dead, random_program()));
    drain();
    first  = int'(rng.below(PROG_W));
    second = (first + 1 + int'(rng.below(PROG_W - 1))) % PROG_W;
    u_dut.u_act.u_ram.g_flop.mem[act_dead][first] ^= 1'b1;
    u_dut.u_act.u_ram.g_flop.mem[act_dead][second] ^= 1'b1;
    slot = maint_slot(MOP_WRITE, TBL_ACT, STAGE, act_dead, '0);
    void'(model_table(slot.body.maint.req));
  endtask

  // ===========================================================================
  // Reset
  // ===========================================================================
  // Reset and sweep, on both sides. Nothing leaves the stage from the first
  // reset edge on, every register reads its reset value right after, and a
  // frame enters in the first cycle after the sweep.
  task automatic reset_and_sweep();
    @(negedge clk);
    rst_n   = 1'b0;
    slot_in = empty_slot();
    rb_idle();
    tb_stage_reset();
    for (int i = 0; i < RING; i++) begin
      ring[i].check = CHECK_NONE;
      pulse_ring[i] = '0;
    end
    rb_expect    = 1'b0;
    stage_enable = 1'b0;
    act_dead     = -1;
    for (int p = 0; p < ACT_PROGS; p++) begin
      act_flipped[p] = 1'b0;
    end
    for (int h = 0; h < HOT_INDEXES; h++) begin
      sal_flipped[h] = 1'b0;
    end
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    for (int a = 0; a < SWEEP_WORDS; a++) begin
      sweep_active = 1'b1;
      sweep_addr   = 14'(a);
      @(negedge clk);
      if (slot_out.kind !== SLOT_EMPTY || {em_hit, em_miss, tcm_hit, tcm_miss} !== '0 ||
          rb_rsp !== '0) begin
        $display("ERROR: output during the sweep, sweep word %0d", a);
        errors++;
      end
    end
    sweep_active = 1'b0;
    issue(frame_slot(1'b0));
    for (int offset = 0; offset < int'(RB_STAGE_SZ); offset += 4) begin
      read_reg(PAGE + 16'(offset));
    end
    resets++;
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================
  initial begin
    longint unsigned seed;
    int unsigned     rounds;
    seed          = run_seed();
    rng           = new(seed);
    errors        = 0;
    cycle         = 0;
    frames        = 0;
    active_frames = 0;
    maint_checked = 0;
    rb_checked    = 0;
    resets        = 0;
    for (int k = 0; k < 4; k++) begin
      lookups_hit[k] = 0;
    end
    rb_expect       = 1'b0;
    act_dead        = -1;
    act_corrected   = 0;
    act_uncorrected = 0;
    sal_corrected   = 0;
    stage_enable    = 1'b0;
    rounds          = max_cycles(6);
    for (int i = 0; i < RING; i++) begin
      ring[i].check = CHECK_NONE;
      pulse_ring[i] = '0;
    end
    for (int p = 0; p < ACT_PROGS; p++) begin
      act_flipped[p] = 1'b0;
      act_touched[p] = 0;
    end
    for (int h = 0; h < HOT_INDEXES; h++) begin
      sal_flipped[h] = 1'b0;
      sal_touched[h] = 0;
    end
    for (int f = 0; f < FLOWS; f++) begin
      for (int k = 0; k < 4; k++) begin
        flow_word[f][k] = 32'(rng.next());
      end
    end
    for (int h = 0; h < HOT_INDEXES; h++) begin
      hot_index[h] = SAL_IDX_W'(rng.below(SAL_WORDS));
      for (int g = 0; g < h; g++) begin
        if (hot_index[g] == hot_index[h]) hot_index[h] = hot_index[h] + SAL_IDX_W'(h);
      end
    end
    $display("tb_stage: stage %0d seed %0d rounds %0d", STAGE, seed, rounds);

    rst_n   = 1'b0;
    slot_in = empty_slot();
    rb_idle();
    sweep_active = 1'b0;
    sweep_addr   = '0;
    reset_and_sweep();

    for (int unsigned r = 0; r < rounds; r++) begin
      // the previous round ends with slots in flight
      if (r == 3) begin
        reset_and_sweep();
      end
      configure(r != 1);
      if (r == rounds - 1) begin
        kill_default_program();
      end
      load_tables((r == rounds - 1) ? 0 : 10);
      traffic(3000);
    end
    drain();

    // Words never flipped since their last write hold clean code words
    for (int p = 0; p < ACT_PROGS; p++) begin
      logic        [MAINT_DATA_W-1:0] words;
      act_prog_t                      prog;
      int unsigned                    word;
      if (act_flipped[p] || p == act_dead) continue;
      void'(tb_stage_reg_write(32'(REG_TBL_INDEX), 32'(p)));
      void'(tb_stage_reg_write(
          32'(REG_TBL_CMD), 32'(MOP_READ) | (32'(TBL_ACT) << 4) | (32'(STAGE) << 8)
      ));
      for (int w = 0; w < MAINT_WORDS; w++) begin
        void'(tb_stage_reg_read(32'(REG_TBL_RDATA) + 4 * w, word));
        words[32*w+:32] = word;
      end
      prog.ops        = words[NUM_OPS*32-1:0];
      prog.sal_instr  = words[32*16+:3];
      prog.sal_enable = words[32*16+3];
      if (u_dut.u_act.u_ram.g_flop.mem[p] !== ACT_CODE_W'(encode(PROG_W, word_t'(prog)))) begin
        $display("ERROR: program RAM word %0d is not the encoded program", p);
        errors++;
      end
    end

    $display("tb_stage: %0d frames (%0d looked up), %0d table slots, %0d register answers", frames,
             active_frames, maint_checked, rb_checked);
    $display("tb_stage: %0d resets", resets);
    if (resets < 2) begin
      $display("ERROR: the reset in traffic did not run");
      errors++;
    end
    $display("tb_stage: program errors %0d corrected %0d uncorrected, array %0d corrected",
             act_corrected, act_uncorrected, sal_corrected);
    $display("tb_stage: exact %0d hits %0d misses, ternary %0d hits %0d misses", lookups_hit[0],
             lookups_hit[1], lookups_hit[2], lookups_hit[3]);
    if (lookups_hit[0] == 0 || lookups_hit[2] == 0) begin
      $display("ERROR: a table never hit");
      errors++;
    end
    if (active_frames < MIN_FRAMES) begin
      $display("ERROR: only %0d frames looked up", active_frames);
      errors++;
    end
    if (act_uncorrected == 0 || act_corrected == 0 || sal_corrected == 0) begin
      $display("ERROR: injected errors were not all seen");
      errors++;
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

  // Watchdog
  initial begin
    #(64'd10 * 64'd400000);
    $display("ERROR: watchdog expired at cycle %0d", cycle);
    $fatal(1, "watchdog");
  end

endmodule
