// =============================================================================
// tb_tcm.sv : unit testbench of the ternary-match table
// =============================================================================

module tb_tcm;

  import mi_pkg::*;
  import mi_tb_pkg::*;
  import mi_secded_ref_pkg::*;

  localparam int LATENCY = 4;
  localparam int ECC_WINDOW = 6;
  localparam int SCRUB_GAP = 2;
  localparam int RESULT_W = $bits(tcm_result_t);
  localparam int CODE_W = RESULT_W + hamming_bits(RESULT_W) + 1;
  localparam int SYNDROME_W = hamming_bits(RESULT_W) + 1;

  // Maintenance data words
  localparam int WORD_MASK = 4;
  localparam int WORD_VALID = 8;
  localparam int WORD_ACTION = 4;

  // ===========================================================================
  // Test selection
  // ===========================================================================
  typedef enum int {
    MODE_RANDOM,
    MODE_ECC,
    MODE_RESET
  } mode_e;

  typedef enum int {
    REQ_IDLE,
    REQ_LOOKUP,
    REQ_MAINT
  } req_kind_e;

  typedef struct {
    req_kind_e        kind;
    logic [KEY_W-1:0] key;
    maint_t           maint;
  } req_t;

  typedef struct {
    bit                    check;
    bit                    lookup;
    bit                    hit;
    logic [ACT_NUM_W-1:0]  action;
    logic [ACT_DATA_W-1:0] data;
    maint_t                maint;
    logic [KEY_W-1:0]      key;
  } expect_t;

  typedef struct {
    int unsigned cycle;
    ecc_event_t  event_value;
  } ecc_expect_t;

  mode_e       mode;
  string       mode_name;
  mi_tb_random rng;
  int unsigned cycle;
  int unsigned max_cycle;
  int unsigned errors;
  int unsigned lookups_checked;
  int unsigned hits_checked;
  int unsigned shadowed_hits;
  int unsigned maint_checked;
  int unsigned ecc_checked;
  int unsigned order_checks;
  int unsigned injections;
  int unsigned resets;
  int unsigned sweep_words;
  int unsigned last_scrub;
  int unsigned last_busy;

  // ===========================================================================
  // Clock and DUT
  // ===========================================================================
  logic        clk;
  logic        rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  logic                        lookup;
  logic       [     KEY_W-1:0] key;
  logic                        maint_valid;
  maint_t                      maint_in;
  logic                        hit;
  logic       [ ACT_NUM_W-1:0] action;
  logic       [ACT_DATA_W-1:0] data;
  maint_t                      maint_out;
  logic                        sweep_active;
  logic       [          13:0] sweep_addr;
  ecc_event_t                  ecc;

  mi_tcm #(
      .STAGE(0)
  ) u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_lookup      (lookup),
      .i_key         (key),
      .i_maint_valid (maint_valid),
      .i_maint       (maint_in),
      .o_hit         (hit),
      .o_action      (action),
      .o_data        (data),
      .o_maint       (maint_out),
      .i_sweep_active(sweep_active),
      .i_sweep_addr  (sweep_addr),
      .o_ecc         (ecc)
  );

  // ===========================================================================
  // Reference model
  // ===========================================================================
  tcm_entry_t               model_entry  [TCM_ENTRIES];
  tcm_result_t              model_result [TCM_ENTRIES];
  logic        [CODE_W-1:0] flip_mask    [TCM_ENTRIES];

  expect_t                  expect_q     [          $];
  ecc_expect_t              ecc_q        [          $];
  int                       inject_q     [          $];
  logic        [CODE_W-1:0] inject_mask_q[          $];
  req_t                     req_q        [          $];

  function automatic void model_clear();
    for (int e = 0; e < TCM_ENTRIES; e++) begin
      model_entry[e]  = '0;
      model_result[e] = '0;
      flip_mask[e]    = '0;
    end
  endfunction

  function automatic int flips(input int index);
    return $countones(flip_mask[index]);
  endfunction

  function automatic logic [SYNDROME_W-1:0] flip_syndrome(input logic [CODE_W-1:0] mask);
    int position;
    position = 0;
    for (int b = 0; b < CODE_W; b++) begin
      if (mask[b]) begin
        position ^= code_bit_position(RESULT_W, b);
      end
    end
    return SYNDROME_W'({^mask, (SYNDROME_W - 1)'(position)});
  endfunction

  function automatic tcm_result_t read_value(input int index);
    if (flips(index) == 2) begin
      return model_result[index] ^ tcm_result_t'(flip_mask[index][RESULT_W-1:0]);
    end
    return model_result[index];
  endfunction

  function automatic bit entry_matches(input tcm_entry_t entry, input logic [KEY_W-1:0] probe);
    return entry.valid && (((probe ^ entry.value) & entry.mask) == '0);
  endfunction

  function automatic void expect_event(input int index);
    ecc_expect_t entry;
    if (flips(index) != 0) begin
      entry.cycle                   = cycle;
      entry.event_value             = '0;
      entry.event_value.corrected   = (flips(index) == 1);
      entry.event_value.uncorrected = (flips(index) == 2);
      entry.event_value.addr        = 16'(index);
      entry.event_value.syndrome    = 10'(flip_syndrome(flip_mask[index]));
      ecc_q.push_back(entry);
    end
  endfunction

  // Lowest matching entry, its result read through SECDED
  function automatic expect_t model_lookup(input logic [KEY_W-1:0] probe);
    expect_t result;
    int      winner;
    result        = '{default: '0};
    result.check  = 1'b1;
    result.lookup = 1'b1;
    result.key    = probe;
    winner        = -1;
    for (int e = TCM_ENTRIES - 1; e >= 0; e--) begin
      if (entry_matches(model_entry[e], probe)) begin
        if (winner >= 0) begin
          shadowed_hits++;
        end
        winner = e;
      end
    end
    if (winner >= 0) begin
      expect_event(winner);
      if (flips(winner) < 2) begin
        result.hit    = 1'b1;
        result.action = model_result[winner].action;
        result.data   = model_result[winner].data;
      end
    end
    return result;
  endfunction

  function automatic logic [MAINT_DATA_W-1:0] entry_words(input tcm_entry_t entry);
    logic [MAINT_DATA_W-1:0] words;
    words                      = '0;
    words[0+:KEY_W]            = entry.value;
    words[WORD_MASK*32+:KEY_W] = entry.mask;
    words[WORD_VALID*32+31]    = entry.valid;
    return words;
  endfunction

  function automatic logic [MAINT_DATA_W-1:0] result_words(input tcm_result_t result);
    logic [MAINT_DATA_W-1:0] words;
    words                            = '0;
    words[0+:ACT_DATA_W]             = result.data;
    words[WORD_ACTION*32+:ACT_NUM_W] = result.action;
    return words;
  endfunction

  // ===========================================================================
  // Checks
  // ===========================================================================
  task automatic check_outputs();
    expect_t want;
    want = expect_q.pop_front();
    if (!want.check) begin
      return;
    end
    if (want.lookup) begin
      lookups_checked++;
      if (hit !== want.hit) begin
        $display("ERROR cycle %0d: key %h hit %b, expected %b", cycle, want.key, hit, want.hit);
        errors++;
      end else if (want.hit) begin
        hits_checked++;
        if (action !== want.action || data !== want.data) begin
          $display("ERROR cycle %0d: key %h action %h data %h, expected %h %h", cycle, want.key,
                   action, data, want.action, want.data);
          errors++;
        end
      end
    end else if (hit !== 1'b0) begin
      $display("ERROR cycle %0d: hit without a lookup", cycle);
      errors++;
    end
    if (maint_out !== want.maint) begin
      $display("ERROR cycle %0d: maintenance result table %0d op %0d index %h done %b flags %b%b",
               cycle, maint_out.table_id, maint_out.op, maint_out.index, maint_out.done,
               maint_out.ecc_single, maint_out.ecc_double);
      $display("ERROR   expected table %0d op %0d index %h done %b flags %b%b; data %0s",
               want.maint.table_id, want.maint.op, want.maint.index, want.maint.done,
               want.maint.ecc_single, want.maint.ecc_double,
               (maint_out.data === want.maint.data) ? "equal" : "differs");
      errors++;
    end else if (want.maint.done) begin
      maint_checked++;
    end
  endtask

  task automatic check_ecc();
    ecc_expect_t want;
    if (ecc.corrected || ecc.uncorrected) begin
      if (ecc_q.size() == 0) begin
        $display("ERROR cycle %0d: unexpected ECC event addr %h", cycle, ecc.addr);
        errors++;
      end else begin
        want = ecc_q.pop_front();
        if (ecc !== want.event_value || cycle <= want.cycle) begin
          $display("ERROR cycle %0d: ECC event %b%b addr %h syndrome %h, expected %b%b %h %h",
                   cycle, ecc.corrected, ecc.uncorrected, ecc.addr, ecc.syndrome,
                   want.event_value.corrected, want.event_value.uncorrected, want.event_value.addr,
                   want.event_value.syndrome);
          errors++;
        end else begin
          ecc_checked++;
        end
      end
    end
    if (ecc_q.size() != 0 && cycle > ecc_q[0].cycle + ECC_WINDOW) begin
      $display("ERROR cycle %0d: ECC event of cycle %0d missing", cycle, ecc_q[0].cycle);
      void'(ecc_q.pop_front());
      errors++;
    end
  endtask

  task automatic check_state();
    logic [CODE_W-1:0] want;
    for (int e = 0; e < TCM_ENTRIES; e++) begin
      if (u_dut.entries_r[e] !== model_entry[e]) begin
        $display("ERROR: entry %0d differs from the model", e);
        errors++;
      end
      want = CODE_W'(encode(RESULT_W, word_t'(model_result[e]))) ^ flip_mask[e];
      if (u_dut.u_ram.g_flop.mem[e] !== want) begin
        $display("ERROR: result word %0d is %h, expected %h", e, u_dut.u_ram.g_flop.mem[e], want);
        errors++;
      end
    end
  endtask

  // ===========================================================================
  // Cycle
  // ===========================================================================
  function automatic maint_t junk_maint();
    return maint_t'(rng.bits($bits(maint_t)));
  endfunction

  // The result RAM is read one cycle after the slot, so a flip waits for an
  // idle cycle, and for any scrub to have written its word back
  task automatic apply_injections();
    while (inject_q.size() != 0 && cycle > last_busy + 1 && cycle >= last_scrub + SCRUB_GAP + 2)
    begin
      int                index;
      logic [CODE_W-1:0] mask;
      index = inject_q.pop_front();
      mask  = inject_mask_q.pop_front();
      if (flip_mask[index] == '0) begin
        u_dut.u_ram.g_flop.mem[index] = u_dut.u_ram.g_flop.mem[index] ^ mask;
        flip_mask[index] = mask;
        injections++;
      end
    end
  endtask

  function automatic expect_t model_apply(input req_t req);
    expect_t want;
    int      index;
    want       = '{default: '0};
    want.check = 1'b1;
    want.maint = req.maint;
    if (req.kind == REQ_LOOKUP) begin
      want       = model_lookup(req.key);
      want.maint = req.maint;
    end else if (req.kind == REQ_MAINT) begin
      index = int'(req.maint.index);
      want.maint.done = 1'b1;
      if (req.maint.table_id == TBL_TCM) begin
        want.maint.ecc_single = 1'b0;
        want.maint.ecc_double = 1'b0;
        if (req.maint.op == MOP_WRITE) begin
          model_entry[index].value = req.maint.data[0+:KEY_W];
          model_entry[index].mask  = req.maint.data[WORD_MASK*32+:KEY_W];
          model_entry[index].valid = req.maint.data[WORD_VALID*32+31];
        end else begin
          want.maint.data = entry_words(model_entry[index]);
        end
      end else begin
        case (req.maint.op)
          MOP_WRITE: begin
            want.maint.ecc_single      = 1'b0;
            want.maint.ecc_double      = 1'b0;
            model_result[index].data   = req.maint.data[0+:ACT_DATA_W];
            model_result[index].action = req.maint.data[WORD_ACTION*32+:ACT_NUM_W];
            flip_mask[index]           = '0;
          end
          MOP_READ: begin
            want.maint.ecc_single = (flips(index) == 1);
            want.maint.ecc_double = (flips(index) == 2);
            want.maint.data       = result_words(read_value(index));
            expect_event(index);
          end
          default: begin
            want.maint.ecc_single = (flips(index) == 1);
            want.maint.ecc_double = (flips(index) == 2);
            expect_event(index);
            if (flips(index) == 1) begin
              flip_mask[index] = '0;
            end
          end
        endcase
      end
    end
    return want;
  endfunction

  task automatic step();
    req_t    req;
    expect_t want;
    @(negedge clk);
    cycle++;
    if (cycle > max_cycle) begin
      $display("ERROR: watchdog at cycle %0d", cycle);
      $finish;
    end
    check_outputs();
    check_ecc();
    apply_injections();

    req.kind  = REQ_IDLE;
    req.key   = KEY_W'(rng.bits(KEY_W));
    req.maint = junk_maint();
    if (req_q.size() != 0) begin
      req = req_q.pop_front();
    end
    lookup      = (req.kind == REQ_LOOKUP);
    key         = req.key;
    maint_valid = (req.kind == REQ_MAINT);
    maint_in    = req.maint;
    if (req.kind != REQ_IDLE) begin
      last_busy = cycle;
    end
    if (req.kind == REQ_MAINT && req.maint.op == MOP_SCRUB) begin
      last_scrub = cycle;
    end
    want = model_apply(req);
    expect_q.push_back(want);
  endtask

  task automatic drain();
    while (req_q.size() != 0) begin
      step();
    end
    repeat (LATENCY + ECC_WINDOW + 1) step();
  endtask

  // ===========================================================================
  // Requests
  // ===========================================================================
  function automatic req_t idle_req();
    req_t req;
    req.kind  = REQ_IDLE;
    req.key   = KEY_W'(rng.bits(KEY_W));
    req.maint = junk_maint();
    return req;
  endfunction

  function automatic void push_lookup(input logic [KEY_W-1:0] probe);
    req_t req;
    req      = idle_req();
    req.kind = REQ_LOOKUP;
    req.key  = probe;
    req_q.push_back(req);
  endfunction

  function automatic void push_maint(input table_e table_id, input maint_op_e op, input int index,
                                     input logic [MAINT_DATA_W-1:0] words);
    req_t req;
    req                = idle_req();
    req.kind           = REQ_MAINT;
    req.maint.op       = op;
    req.maint.table_id = table_id;
    req.maint.stage    = '0;
    req.maint.index    = MAINT_IDX_W'(index);
    if (op == MOP_WRITE) begin
      // Bits outside the layout carry noise, which the write ignores
      if (table_id == TBL_TCM) begin
        req.maint.data = words | (req.maint.data & ~entry_words('1));
      end else begin
        req.maint.data = words | (req.maint.data & ~result_words('1));
      end
    end
    req_q.push_back(req);
    if (op == MOP_SCRUB) begin
      repeat (SCRUB_GAP) req_q.push_back(idle_req());
    end
  endfunction

  // Masks from exact to wildcard, with a few set bits in between
  function automatic logic [KEY_W-1:0] random_mask();
    case (rng.below(
        50
    ))
      0: return '0;
      1, 2, 3, 4, 5, 6, 7, 8, 9, 10: return '1;
      11, 12, 13, 14, 15, 16, 17, 18, 19, 20:
      return KEY_W'(rng.bits(KEY_W)) & KEY_W'(rng.bits(KEY_W)) & KEY_W'(rng.bits(KEY_W));
      21, 22, 23, 24, 25: return ~(KEY_W'(1) << rng.below(KEY_W));
      default: return KEY_W'(rng.bits(KEY_W));
    endcase
  endfunction

  // Now and then an entry that covers another one, so several entries match
  // one key and the lowest must win
  function automatic tcm_entry_t random_entry();
    tcm_entry_t entry;
    tcm_entry_t other;
    entry.value = KEY_W'(rng.bits(KEY_W));
    entry.mask  = random_mask();
    entry.valid = rng.chance(85);
    if (rng.chance(25)) begin
      other       = model_entry[rng.below(TCM_ENTRIES)];
      entry.value = other.value;
      entry.mask  = other.mask & (rng.chance(50) ? '1 : KEY_W'(rng.bits(KEY_W)));
    end
    return entry;
  endfunction

  function automatic tcm_result_t random_result();
    tcm_result_t result;
    result.action = ACT_NUM_W'(rng.bits(ACT_NUM_W));
    result.data   = ACT_DATA_W'(rng.bits(ACT_DATA_W));
    return result;
  endfunction

  // A key that matches the entry, with random bits where it does not care
  function automatic logic [KEY_W-1:0] key_for(input tcm_entry_t entry);
    return (entry.value & entry.mask) | (KEY_W'(rng.bits(KEY_W)) & ~entry.mask);
  endfunction

  function automatic logic [KEY_W-1:0] random_probe();
    if (rng.chance(85)) begin
      return key_for(model_entry[rng.below(TCM_ENTRIES)]);
    end
    return KEY_W'(rng.bits(KEY_W));
  endfunction

  // ===========================================================================
  // Reset and sweep
  // ===========================================================================
  task automatic reset_dut(input int unsigned cycles);
    expect_t idle_expect;
    @(negedge clk);
    cycle++;
    rst_n        = 1'b0;
    lookup       = 1'b0;
    maint_valid  = 1'b0;
    maint_in     = junk_maint();
    sweep_active = 1'b0;
    sweep_addr   = '0;
    req_q.delete();
    inject_q.delete();
    inject_mask_q.delete();
    expect_q.delete();
    ecc_q.delete();
    repeat (cycles) begin
      @(negedge clk);
      cycle++;
      if (hit !== 1'b0 || ecc.corrected || ecc.uncorrected) begin
        $display("ERROR cycle %0d: output activity in reset", cycle);
        errors++;
      end
    end
    rst_n = 1'b1;
    resets++;

    sweep_active = 1'b1;
    for (int unsigned a = 0; a < sweep_words; a++) begin
      sweep_addr = 14'(a);
      @(negedge clk);
      cycle++;
      if (hit !== 1'b0 || ecc.corrected || ecc.uncorrected) begin
        $display("ERROR cycle %0d: output activity during the reset sweep", cycle);
        errors++;
      end
    end
    sweep_active = 1'b0;
    sweep_addr   = '0;
    model_clear();
    check_state();

    idle_expect       = '{default: '0};
    idle_expect.check = 1'b1;
    idle_expect.maint = maint_in;
    repeat (LATENCY) expect_q.push_back(idle_expect);
    last_scrub = 0;
    last_busy  = cycle;
  endtask

  // ===========================================================================
  // Scenarios
  // ===========================================================================
  // A write with lookups of keys that match the old and the new entry in the
  // cycles around it, so the frame order against the slot is checked
  function automatic void push_ordered_write(input table_e table_id, input int index);
    tcm_entry_t             entry;
    logic       [KEY_W-1:0] old_key;
    logic       [KEY_W-1:0] new_key;
    entry   = random_entry();
    old_key = key_for(model_entry[index]);
    new_key = key_for(entry);
    repeat (rng.below(3)) push_lookup(rng.chance(50) ? old_key : new_key);
    if (table_id == TBL_TCM) begin
      push_maint(TBL_TCM, MOP_WRITE, index, entry_words(entry));
    end else begin
      push_maint(TBL_TCM_RES, MOP_WRITE, index, result_words(random_result()));
    end
    repeat (rng.below(
        4
    )) begin
      push_lookup(rng.chance(50) ? old_key : new_key);
      order_checks++;
    end
  endfunction

  task automatic random_traffic(input int count, input int inject_pct);
    int                index;
    logic [CODE_W-1:0] mask;
    int                first;
    int                second;
    for (int i = 0; i < count; i++) begin
      index = int'(rng.below(TCM_ENTRIES));
      case (rng.below(
          20
      ))
        0, 1, 2: push_ordered_write(TBL_TCM, index);
        3, 4: push_ordered_write(TBL_TCM_RES, index);
        5: push_maint(TBL_TCM, MOP_READ, index, '0);
        6: push_maint(TBL_TCM_RES, MOP_READ, index, '0);
        7: push_maint(TBL_TCM_RES, MOP_SCRUB, index, '0);
        8: req_q.push_back(idle_req());
        default: push_lookup(random_probe());
      endcase
      if (rng.chance(inject_pct)) begin
        first  = int'(rng.below(CODE_W));
        second = int'(rng.below(CODE_W - 1));
        if (second >= first) begin
          second++;
        end
        mask = CODE_W'(1) << first;
        if (rng.chance(40)) begin
          mask |= CODE_W'(1) << second;
        end
        inject_q.push_back(int'(rng.below(TCM_ENTRIES)));
        inject_mask_q.push_back(mask);
        req_q.push_back(idle_req());
        req_q.push_back(idle_req());
      end
      while (req_q.size() > 4) begin
        step();
      end
    end
    drain();
  endtask

  task automatic fill_all();
    for (int e = 0; e < TCM_ENTRIES; e++) begin
      push_maint(TBL_TCM, MOP_WRITE, e, entry_words(random_entry()));
      push_maint(TBL_TCM_RES, MOP_WRITE, e, result_words(random_result()));
    end
    drain();
  endtask

  task automatic run_reset();
    for (int r = 0; r < 4; r++) begin
      fill_all();
      random_traffic(200 + int'(rng.below(300)), 3);
      push_maint(TBL_TCM, MOP_WRITE, int'(rng.below(TCM_ENTRIES)), entry_words(random_entry()));
      push_maint(TBL_TCM_RES, MOP_SCRUB, int'(rng.below(TCM_ENTRIES)), '0);
      repeat (1 + rng.below(4)) step();
      reset_dut(1 + rng.below(5));

      // Access in the first cycle after the sweep: the entries were cleared
      // by the reset, so a lookup misses and a read returns zero
      if (rng.chance(50)) begin
        push_lookup(KEY_W'(rng.bits(KEY_W)));
      end
      push_maint(TBL_TCM, MOP_READ, int'(rng.below(TCM_ENTRIES)), '0);
      push_maint(TBL_TCM_RES, MOP_READ, int'(rng.below(TCM_ENTRIES)), '0);
      fill_all();
      random_traffic(100, 0);
      check_state();
    end
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================
  initial begin
    rst_n        = 1'b0;
    lookup       = 1'b0;
    key          = '0;
    maint_valid  = 1'b0;
    maint_in     = '0;
    sweep_active = 1'b0;
    sweep_addr   = '0;
    errors       = 0;
    cycle        = 0;
    last_scrub   = 0;
    last_busy    = 0;
    rng          = new(run_seed());
    max_cycle    = max_cycles(1_000_000);
    if (!$value$plusargs("sweep_words=%d", sweep_words)) begin
      sweep_words = SWEEP_WORDS;
    end
    if (!$value$plusargs("mode=%s", mode_name)) begin
      mode_name = "random";
    end
    case (mode_name)
      "random": mode = MODE_RANDOM;
      "ecc":    mode = MODE_ECC;
      "reset":  mode = MODE_RESET;
      default: begin
        $display("ERROR: unknown mode %s", mode_name);
        $finish;
      end
    endcase
    $display("tb_tcm: mode %s, %0d entries, seed %0d", mode_name, TCM_ENTRIES, run_seed());

    reset_dut(3);
    case (mode)
      MODE_RANDOM: begin
        fill_all();
        random_traffic(20000, 0);
        check_state();
      end
      MODE_ECC: begin
        fill_all();
        random_traffic(20000, 20);
        check_state();
      end
      default: run_reset();
    endcase

    if (lookups_checked == 0 || hits_checked == 0 || maint_checked == 0 || shadowed_hits == 0 ||
        order_checks == 0) begin
      $display("ERROR: too few checks (%0d lookups, %0d hits, %0d shadowed, %0d slots)",
               lookups_checked, hits_checked, shadowed_hits, maint_checked);
      errors++;
    end
    if (mode == MODE_ECC && (ecc_checked == 0 || injections == 0)) begin
      $display("ERROR: no ECC events checked");
      errors++;
    end
    if (mode == MODE_RESET && resets < 5) begin
      $display("ERROR: only %0d resets", resets);
      errors++;
    end

    $display("tb_tcm: %0d lookups (%0d hits, %0d with a lower entry shadowing), %0d slots",
             lookups_checked, hits_checked, shadowed_hits, maint_checked);
    $display("tb_tcm: %0d ECC events, %0d injections, %0d resets, %0d cycles", ecc_checked,
             injections, resets, cycle);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("ERROR: %0d errors", errors);
    end
    $finish;
  end

endmodule
