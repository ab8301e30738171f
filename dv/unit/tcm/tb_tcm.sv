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
  localparam int ECC_PORTS = 1;
  localparam int NUM_WORDS = TCM_ENTRIES;
  localparam int RESULT_W = $bits(tcm_result_t);
  localparam int CODE_W = RESULT_W + hamming_bits(RESULT_W) + 1;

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

  `include "tb_match_harness.svh"

  mode_e       mode;
  int unsigned shadowed_hits;
  int unsigned order_checks;

  // ===========================================================================
  // DUT
  // ===========================================================================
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
  tcm_entry_t  model_entry [TCM_ENTRIES];
  tcm_result_t model_result[TCM_ENTRIES];

  function automatic void model_clear();
    for (int e = 0; e < TCM_ENTRIES; e++) begin
      model_entry[e]  = '0;
      model_result[e] = '0;
      flip_mask[e]    = '0;
    end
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

  function automatic void expect_word_event(input int index);
    ecc_expect_t entry;
    if (flips(index) != 0) begin
      entry.cycle                   = cycle;
      entry.event_value             = '0;
      entry.event_value.corrected   = (flips(index) == 1);
      entry.event_value.uncorrected = (flips(index) == 2);
      entry.event_value.addr        = 16'(index);
      entry.event_value.syndrome    = 10'(flip_syndrome(RESULT_W, word_t'(flip_mask[index])));
      ecc_q[0].push_back(entry);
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
      expect_word_event(winner);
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
  // Table hooks of the harness
  // ===========================================================================
  // The result RAM is read one cycle after the slot, so a flip waits for an
  // idle cycle, and for any scrub to have written its word back
  function automatic bit injection_ready();
    return cycle > last_busy + 1 && cycle >= last_scrub + SCRUB_GAP + 2;
  endfunction

  task automatic flip_word(input int index, input logic [CODE_W-1:0] mask);
    u_dut.u_ram.g_flop.mem[index] = u_dut.u_ram.g_flop.mem[index] ^ mask;
  endtask

  function automatic void store_word(input int index, input logic [MAINT_DATA_W-1:0] words);
    model_result[index].data   = words[0+:ACT_DATA_W];
    model_result[index].action = words[WORD_ACTION*32+:ACT_NUM_W];
  endfunction

  function automatic logic [MAINT_DATA_W-1:0] word_data(input int index);
    return result_words(read_value(index));
  endfunction

  // The entries sit in flops without SECDED, the results in the RAM
  function automatic void apply_maint(input maint_t maint, inout expect_t want);
    int index;
    index = int'(maint.index);
    if (maint.table_id != TBL_TCM) begin
      apply_word_slot(index, maint, want);
      return;
    end
    want.maint.ecc_single = 1'b0;
    want.maint.ecc_double = 1'b0;
    if (maint.op == MOP_WRITE) begin
      model_entry[index].value = maint.data[0+:KEY_W];
      model_entry[index].mask  = maint.data[WORD_MASK*32+:KEY_W];
      model_entry[index].valid = maint.data[WORD_VALID*32+31];
    end else begin
      want.maint.data = entry_words(model_entry[index]);
    end
  endfunction

  // ===========================================================================
  // Requests
  // ===========================================================================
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
      push_idle(SCRUB_GAP);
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
    int index;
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
        8: push_idle(1);
        default: push_lookup(random_probe());
      endcase
      if (rng.chance(inject_pct)) begin
        inject_q.push_back(int'(rng.below(TCM_ENTRIES)));
        inject_mask_q.push_back(random_flips());
        push_idle(2);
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
    start_run("random", 1_000_000);
    case (mode_name)
      "random": mode = MODE_RANDOM;
      "ecc":    mode = MODE_ECC;
      "reset":  mode = MODE_RESET;
      default:  unknown_mode();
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
    finish_run();
  end

endmodule
