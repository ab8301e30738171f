// =============================================================================
// tb_sal.sv : unit testbench of the stateful ALU
// =============================================================================

module tb_sal;

  import mi_pkg::*;
  import mi_tb_pkg::*;
  import mi_secded_ref_pkg::*;

  parameter int WORDS = SAL_WORDS;
  parameter int RD_TO_EX = 6;

  localparam int HALF_W = 32;
  localparam int WORD_W = 2 * HALF_W;
  localparam int IDX_W = $clog2(WORDS);
  localparam int CODE_W = WORD_W + hamming_bits(WORD_W) + 1;
  localparam int OP_DELAY = RD_TO_EX - 1;
  localparam int WRITE_DELAY = RD_TO_EX + 1;
  localparam int HOT_INDEXES = 4;
  localparam int DRAIN_CYCLES = 2 * RD_TO_EX + 4;
  localparam int MIN_CHECKS = 1000;

  // ===========================================================================
  // Test selection
  // ===========================================================================
  typedef enum int {
    MODE_RANDOM,
    MODE_B2B,
    MODE_ECC,
    MODE_RESET
  } mode_e;

  typedef enum int {
    ACC_NONE,
    ACC_FRAME,
    ACC_SPECULATIVE,
    ACC_READ,
    ACC_WRITE,
    ACC_SCRUB
  } access_e;

  typedef struct {
    access_e           kind;
    logic [IDX_W-1:0]  index;
    logic [WORD_W-1:0] data;
  } access_t;

  typedef struct {
    bit                valid;
    logic [IDX_W-1:0]  index;
    logic [WORD_W-1:0] old;
    logic [HALF_W-1:0] out;
    logic              pred;
    logic              single;
    logic              double_error;
    logic [9:0]        syndrome;
  } expect_t;

  mode_e       mode;
  string       mode_name;
  int unsigned run_cycles;
  mi_tb_random rng;
  int unsigned errors;
  int unsigned checks;
  int unsigned cycle;

  int          bubble_pct;
  int          frame_pct;
  int          speculative_pct;
  int          hot_pct;
  int          inject_pct;
  int unsigned reset_gap;
  int unsigned next_reset;
  bit          force_access;
  int unsigned resets;
  int unsigned injections;
  int unsigned ecc_checks;
  int unsigned wall_cycles;
  int unsigned wall_limit;

  // ===========================================================================
  // Clock, watchdog and DUT
  // ===========================================================================
  logic        clk;
  logic        rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  logic                    rd_valid;
  logic       [ IDX_W-1:0] rd_index;
  logic                    op_valid;
  logic                    op_write;
  logic                    op_scrub;
  sal_instr_t              instr;
  logic       [HALF_W-1:0] cmp_value;
  logic       [HALF_W-1:0] lo_value;
  logic       [HALF_W-1:0] hi_value;
  logic                    out_valid;
  logic       [WORD_W-1:0] out_old;
  logic       [HALF_W-1:0] out_value;
  logic                    out_pred;
  logic                    out_single;
  logic                    out_double;
  logic                    sweep_active;
  logic       [      13:0] sweep_addr;
  ecc_event_t              ecc;

  mi_sal #(
      .WORDS   (WORDS),
      .HALF_W  (HALF_W),
      .RD_TO_EX(RD_TO_EX)
  ) u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_rd_valid    (rd_valid),
      .i_rd_index    (rd_index),
      .i_op_valid    (op_valid),
      .i_op_write    (op_write),
      .i_op_scrub    (op_scrub),
      .i_instr       (instr),
      .i_cmp_value   (cmp_value),
      .i_lo_value    (lo_value),
      .i_hi_value    (hi_value),
      .o_valid       (out_valid),
      .o_old         (out_old),
      .o_out         (out_value),
      .o_pred        (out_pred),
      .o_ecc_single  (out_single),
      .o_ecc_double  (out_double),
      .i_sweep_active(sweep_active),
      .i_sweep_addr  (sweep_addr),
      .o_ecc         (ecc)
  );

  // ===========================================================================
  // Reference: serial execution
  // ===========================================================================
  logic        [WORD_W-1:0] model_mem  [WORDS];
  logic        [CODE_W-1:0] flip_mask  [WORDS];
  int unsigned              last_access[WORDS];

  function automatic bit ref_compare(input int cmp, input logic [HALF_W-1:0] lo,
                                     input logic [HALF_W-1:0] operand);
    case (cmp)
      0:       return 1'b1;
      1:       return lo == operand;
      2:       return lo != operand;
      3:       return lo < operand;
      4:       return lo >= operand;
      5:       return lo > operand;
      6:       return lo <= operand;
      default: return 1'b0;
    endcase
  endfunction

  function automatic logic [HALF_W-1:0] ref_update(input int code, input logic [HALF_W-1:0] old,
                                                   input logic [HALF_W-1:0] operand);
    case (code)
      1:       return operand;
      2:       return old + operand;
      3:       return old - operand;
      4:       return (old < operand) ? old : operand;
      5:       return (old > operand) ? old : operand;
      6:       return '0;
      default: return old;
    endcase
  endfunction

  function automatic expect_t ref_execute(
      input access_t access, input sal_instr_t instruction, input logic [HALF_W-1:0] cmp_operand,
      input logic [HALF_W-1:0] lo_operand, input logic [HALF_W-1:0] hi_operand);
    expect_t              result;
    logic    [WORD_W-1:0] value;
    logic    [HALF_W-1:0] lo;
    logic    [HALF_W-1:0] hi;
    logic    [HALF_W-1:0] new_lo;
    logic    [HALF_W-1:0] new_hi;
    int                   flips;
    bit                   p;

    value               = model_mem[access.index];
    flips               = $countones(flip_mask[access.index]);
    result.valid        = 1'b1;
    result.index        = access.index;
    result.single       = (flips == 1);
    result.double_error = (flips == 2);
    result.syndrome     = 10'(flip_syndrome(WORD_W, word_t'(flip_mask[access.index])));
    if (flips == 2) begin
      value = value ^ flip_mask[access.index][WORD_W-1:0];
    end
    lo = value[HALF_W-1:0];
    hi = value[WORD_W-1:HALF_W];
    p = ref_compare(int'(instruction.cmp), lo, cmp_operand);
    new_lo = ref_update(p ? int'(instruction.lo_true) : int'(instruction.lo_false), lo, lo_operand);
    new_hi = ref_update(p ? int'(instruction.hi_true) : int'(instruction.hi_false), hi, hi_operand);
    result.old = value;
    result.pred = p;
    case (instruction.out_sel)
      OUT_OLD_LO: result.out = lo;
      OUT_NEW_LO: result.out = new_lo;
      OUT_OLD_HI: result.out = hi;
      default:    result.out = new_hi;
    endcase
    // A scrub leaves an uncorrectable word in place
    if (access.kind != ACC_READ && !(access.kind == ACC_SCRUB && flips == 2)) begin
      model_mem[access.index] = {new_hi, new_lo};
      flip_mask[access.index] = '0;
    end
    return result;
  endfunction

  // ===========================================================================
  // Stimulus helpers
  // ===========================================================================
  logic    [IDX_W-1:0] hot_index[HOT_INDEXES];
  access_t             issued   [          $];
  expect_t             expected;

  function automatic logic [IDX_W-1:0] pick_index();
    if (rng.chance(hot_pct)) begin
      return hot_index[rng.below(HOT_INDEXES)];
    end
    return IDX_W'(rng.below(WORDS));
  endfunction

  // Operands lean on small values and on the current register, so equal and
  // near compares and wrapping sums are frequent
  function automatic logic [HALF_W-1:0] pick_operand(input logic [HALF_W-1:0] near);
    case (rng.below(
        5
    ))
      0:       return HALF_W'(rng.below(4));
      1:       return near;
      2:       return near + HALF_W'(rng.below(3)) - 1;
      3:       return ~HALF_W'(rng.below(4));
      default: return HALF_W'(rng.next());
    endcase
  endfunction

  function automatic access_t new_access();
    access_t access;
    int      roll;
    access.kind  = ACC_NONE;
    access.index = pick_index();
    access.data  = WORD_W'(rng.next());
    roll         = int'(rng.below(100));
    if (roll < bubble_pct) begin
      access.kind = ACC_NONE;
    end else if (roll < bubble_pct + frame_pct) begin
      access.kind = ACC_FRAME;
    end else if (roll < bubble_pct + frame_pct + speculative_pct) begin
      access.kind = ACC_SPECULATIVE;
    end else begin
      case (rng.below(
          3
      ))
        0:       access.kind = ACC_READ;
        1:       access.kind = ACC_WRITE;
        default: access.kind = ACC_SCRUB;
      endcase
    end
    return access;
  endfunction

  function automatic sal_instr_t random_instr();
    sal_instr_t value;
    value = sal_instr_t'(rng.bits($bits(sal_instr_t)));
    return value;
  endfunction

  // ===========================================================================
  // Checks
  // ===========================================================================
  task automatic check_outputs();
    if (out_valid !== expected.valid) begin
      $display("ERROR cycle %0d: o_valid %b, expected %b", cycle, out_valid, expected.valid);
      errors++;
      return;
    end
    if (!expected.valid) begin
      if (ecc.corrected || ecc.uncorrected) begin
        $display("ERROR cycle %0d: error event without an access", cycle);
        errors++;
      end
      return;
    end
    checks++;
    if (out_old !== expected.old) begin
      $display("ERROR cycle %0d: index %0d old %h, expected %h", cycle, expected.index, out_old,
               expected.old);
      errors++;
    end
    if (out_value !== expected.out || out_pred !== expected.pred) begin
      $display("ERROR cycle %0d: index %0d out %h pred %b, expected %h %b", cycle, expected.index,
               out_value, out_pred, expected.out, expected.pred);
      errors++;
    end
    if (out_single !== expected.single || out_double !== expected.double_error) begin
      $display("ERROR cycle %0d: index %0d ECC flags %b%b, expected %b%b", cycle, expected.index,
               out_single, out_double, expected.single, expected.double_error);
      errors++;
    end
    if (ecc.corrected !== expected.single || ecc.uncorrected !== expected.double_error) begin
      $display("ERROR cycle %0d: index %0d ECC event %b%b, expected %b%b", cycle, expected.index,
               ecc.corrected, ecc.uncorrected, expected.single, expected.double_error);
      errors++;
    end else if (expected.single || expected.double_error) begin
      ecc_checks++;
      if (ecc.addr !== 16'(expected.index) || ecc.syndrome !== expected.syndrome) begin
        $display("ERROR cycle %0d: ECC event address %0d syndrome %h, expected %0d %h", cycle,
                 ecc.addr, ecc.syndrome, expected.index, expected.syndrome);
        errors++;
      end
    end
  endtask

  // Every word in the RAM equals the encoded reference word with its flips
  task automatic check_array();
    logic [CODE_W-1:0] want;
    for (int i = 0; i < WORDS; i++) begin
      want = CODE_W'(encode(WORD_W, word_t'(model_mem[i]))) ^ flip_mask[i];
      if (u_dut.u_ram.g_flop.mem[i] !== want) begin
        $display("ERROR: RAM word %0d is %h, expected %h", i, u_dut.u_ram.g_flop.mem[i], want);
        errors++;
      end
    end
  endtask

  // ===========================================================================
  // Cycle
  // ===========================================================================
  task automatic drive_idle();
    rd_valid  = 1'b0;
    rd_index  = '0;
    op_valid  = 1'b0;
    op_write  = 1'b0;
    op_scrub  = 1'b0;
    instr     = '0;
    cmp_value = '0;
    lo_value  = '0;
    hi_value  = '0;
  endtask

  // Flips one or two bits of a word with no access in flight, so the flip
  // falls between two accesses of the serial order
  task automatic maybe_inject();
    logic [ IDX_W-1:0] index;
    logic [CODE_W-1:0] mask;
    int                first;
    int                second;
    if (!rng.chance(inject_pct)) begin
      return;
    end
    index = hot_index[rng.below(HOT_INDEXES)];
    if (cycle < last_access[index] + WRITE_DELAY + 1 || flip_mask[index] != '0) begin
      return;
    end
    first  = int'(rng.below(CODE_W));
    second = int'(rng.below(CODE_W));
    mask   = CODE_W'(1) << first;
    if (rng.chance(40) && second != first) begin
      mask = mask | (CODE_W'(1) << second);
    end
    u_dut.u_ram.g_flop.mem[index] = u_dut.u_ram.g_flop.mem[index] ^ mask;
    flip_mask[index]              = mask;
    injections++;
  endtask

  task automatic step(input bit allow_new);
    access_t                 access;
    access_t                 due;
    sal_instr_t              instruction;
    logic       [WORD_W-1:0] current;

    @(negedge clk);
    cycle++;
    check_outputs();
    expected.valid = 1'b0;
    maybe_inject();
    drive_idle();

    // New access, read now
    access.kind  = ACC_NONE;
    access.index = '0;
    access.data  = '0;
    if (allow_new) begin
      access = new_access();
      while (force_access && access.kind == ACC_NONE) begin
        access = new_access();
      end
      force_access = 1'b0;
    end
    if (access.kind != ACC_NONE) begin
      rd_valid                  = 1'b1;
      rd_index                  = access.index;
      last_access[access.index] = cycle;
    end
    issued.push_back(access);

    // Operation of the access read OP_DELAY cycles ago
    due     = issued.pop_front();
    current = model_mem[due.index];
    case (due.kind)
      ACC_FRAME: begin
        instruction = random_instr();
        op_valid    = 1'b1;
        op_write    = 1'b1;
        op_scrub    = 1'b0;
        cmp_value   = pick_operand(current[HALF_W-1:0]);
        lo_value    = pick_operand(current[HALF_W-1:0]);
        hi_value    = pick_operand(current[WORD_W-1:HALF_W]);
      end
      ACC_READ, ACC_SCRUB, ACC_WRITE: begin
        instruction          = '0;
        instruction.cmp      = CMP_TRUE;
        instruction.lo_true  = (due.kind == ACC_WRITE) ? UPD_SET : UPD_KEEP;
        instruction.hi_true  = instruction.lo_true;
        instruction.lo_false = UPD_KEEP;
        instruction.hi_false = UPD_KEEP;
        instruction.out_sel  = OUT_OLD_LO;
        op_valid             = 1'b1;
        op_write             = (due.kind != ACC_READ);
        op_scrub             = (due.kind == ACC_SCRUB);
        lo_value             = due.data[HALF_W-1:0];
        hi_value             = due.data[WORD_W-1:HALF_W];
      end
      default: begin
        instruction = '0;
      end
    endcase
    instr = instruction;
    if (op_valid) begin
      expected = ref_execute(due, instruction, cmp_value, lo_value, hi_value);
    end
  endtask

  task automatic clear_pipeline();
    issued.delete();
    for (int k = 0; k < OP_DELAY; k++) begin
      access_t idle;
      idle.kind  = ACC_NONE;
      idle.index = '0;
      idle.data  = '0;
      issued.push_back(idle);
    end
    expected.valid = 1'b0;
  endtask

  // Reset, then the sweep. The model forgets what was in flight and every
  // word reads as zero.
  task automatic reset_and_sweep(input int unsigned reset_cycles);
    @(negedge clk);
    rst_n = 1'b0;
    drive_idle();
    sweep_active = 1'b0;
    repeat (reset_cycles) @(negedge clk);
    rst_n = 1'b1;
    for (int i = 0; i < WORDS; i++) begin
      sweep_active = 1'b1;
      sweep_addr   = 14'(i);
      @(negedge clk);
    end
    sweep_active = 1'b0;
    sweep_addr   = '0;
    for (int i = 0; i < WORDS; i++) begin
      model_mem[i]   = '0;
      flip_mask[i]   = '0;
      last_access[i] = 0;
    end
    clear_pipeline();
    force_access = 1'b1;
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================
  initial begin
    longint unsigned seed;
    seed   = run_seed();
    rng    = new(seed);
    errors = 0;
    checks = 0;
    cycle  = 0;
    if (!$value$plusargs("mode=%s", mode_name)) begin
      mode_name = "random";
    end
    run_cycles      = max_cycles(20000);

    bubble_pct      = 30;
    frame_pct       = 40;
    speculative_pct = 10;
    hot_pct         = 90;
    inject_pct      = 0;
    reset_gap       = 0;
    case (mode_name)
      "random": mode = MODE_RANDOM;
      "b2b": begin
        mode            = MODE_B2B;
        bubble_pct      = 3;
        frame_pct       = 87;
        speculative_pct = 5;
        hot_pct         = 97;
      end
      "ecc": begin
        mode       = MODE_ECC;
        inject_pct = 10;
      end
      "reset": begin
        mode      = MODE_RESET;
        reset_gap = 3000;
      end
      default: begin
        $fatal(1, "unknown mode %s", mode_name);
      end
    endcase
    $display("tb_sal: mode %s seed %0d words %0d read to execute %0d", mode_name, seed, WORDS,
             RD_TO_EX);

    for (int h = 0; h < HOT_INDEXES; h++) begin
      hot_index[h] = IDX_W'(rng.below(WORDS));
    end
    // two of the indexes differ in one bit only, to catch a short compare
    hot_index[1] = hot_index[0] ^ IDX_W'(1 << rng.below(IDX_W));

    resets = 0;
    injections = 0;
    ecc_checks = 0;
    next_reset = reset_gap / 2 + rng.below(reset_gap + 1);
    wall_limit = run_cycles + DRAIN_CYCLES + (run_cycles / (reset_gap / 2 + 1) + 2) * (WORDS + 8) +
        1000;

    drive_idle();
    sweep_active = 1'b0;
    sweep_addr   = '0;
    rst_n        = 1'b0;
    reset_and_sweep(3);

    while (cycle < run_cycles) begin
      if (reset_gap != 0 && cycle >= next_reset) begin
        reset_and_sweep(1 + rng.below(3));
        resets++;
        next_reset = cycle + reset_gap / 2 + rng.below(reset_gap);
      end
      // change the hot set now and then
      if (rng.chance(1) && rng.chance(10)) begin
        hot_index[rng.below(HOT_INDEXES)] = IDX_W'(rng.below(WORDS));
      end
      step(1'b1);
    end

    repeat (DRAIN_CYCLES) step(1'b0);
    check_array();

    $display("tb_sal: %0d accesses checked, %0d resets, %0d flips injected, %0d seen, %0d errors",
             checks, resets, injections, ecc_checks, errors);
    if (inject_pct != 0 && ecc_checks == 0) begin
      $display("ERROR: no injected error was seen");
      errors++;
    end
    if (reset_gap != 0 && resets == 0) begin
      $display("ERROR: no reset was applied");
      errors++;
    end
    if (checks < MIN_CHECKS) begin
      $display("ERROR: only %0d accesses checked", checks);
      errors++;
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

  // Watchdog
  initial begin
    wall_cycles = 0;
    wall_limit  = 0;
  end

  always @(posedge clk) begin
    wall_cycles <= wall_cycles + 1;
    if (wall_limit != 0 && wall_cycles > wall_limit) begin
      $display("ERROR: watchdog expired at cycle %0d", wall_cycles);
      $fatal(1, "watchdog");
    end
  end

endmodule
