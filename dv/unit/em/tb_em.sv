// =============================================================================
// tb_em.sv : unit testbench of the exact-match table
// =============================================================================

`define TB_EM_RAM(BANK, WAY) u_dut.g_bank[BANK].u_bank.g_way[WAY].u_ram.g_flop.mem

module tb_em;

  import mi_pkg::*;
  import mi_tb_pkg::*;
  import mi_secded_ref_pkg::*;
  import mi_em_ref_pkg::*;

  localparam int LATENCY = 5;
  localparam int ECC_WINDOW = 6;
  localparam int SCRUB_GAP = 2;
  localparam int ECC_PORTS = NUM_BANKS;
  localparam int NUM_WORDS = NUM_LOCS;
  localparam int MAX_PATH = 12;
  localparam int MAX_NODES = 4096;
  localparam int POOL_KEYS = 12;

  // ===========================================================================
  // Test selection
  // ===========================================================================
  typedef enum int {
    MODE_CUCKOO,
    MODE_RACE,
    MODE_MAINT,
    MODE_ECC,
    MODE_RESET
  } mode_e;

  `include "tb_match_harness.svh"

  mode_e       mode;
  int unsigned race_lookups;
  int unsigned multi_copy_lookups;
  int unsigned moves;

  // ===========================================================================
  // DUT
  // ===========================================================================
  mi_em #(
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

  // Hash check against the bit-serial definition
  logic [KEY_W-1:0] crc_key;
  logic [     31:0] crc_parallel0;
  logic [     31:0] crc_parallel1;

  mi_crc #(
      .POLY (EM_POLY0),
      .IN_W (KEY_W),
      .OUT_W(32)
  ) u_crc0 (
      .i_data(crc_key),
      .o_crc (crc_parallel0)
  );

  mi_crc #(
      .POLY (EM_POLY1),
      .IN_W (KEY_W),
      .OUT_W(32)
  ) u_crc1 (
      .i_data(crc_key),
      .o_crc (crc_parallel1)
  );

  // ===========================================================================
  // Reference model
  // ===========================================================================
  // Table contents as written, the flips injected into each RAM word, and
  // the keys that software considers present with their location.
  em_entry_t             model_entry   [ NUM_LOCS];
  em_entry_t             present       [logic       [KEY_W-1:0]];
  int                    present_loc   [logic       [KEY_W-1:0]];
  logic      [KEY_W-1:0] present_keys  [        $];
  logic      [KEY_W-1:0] pool          [POOL_KEYS];
  bit                    track_present;


  function automatic void model_clear();
    for (int loc = 0; loc < NUM_LOCS; loc++) begin
      model_entry[loc] = '0;
      flip_mask[loc]   = '0;
    end
    present.delete();
    present_loc.delete();
    present_keys.delete();
  endfunction

  // Entry as the decoder gives it: corrected for one flip, raw for two
  function automatic em_entry_t read_value(input int loc);
    if (flips(loc) == 2) begin
      return model_entry[loc] ^ em_entry_t'(flip_mask[loc][ENTRY_W-1:0]);
    end
    return model_entry[loc];
  endfunction

  function automatic ecc_event_t way_event(input int loc);
    ecc_event_t value;
    value             = '0;
    value.corrected   = (flips(loc) == 1);
    value.uncorrected = (flips(loc) == 2);
    value.addr        = loc_ecc_addr(loc);
    value.syndrome    = 10'(flip_syndrome(ENTRY_W, word_t'(flip_mask[loc])));
    return value;
  endfunction

  // One event per bank: any corrected and any uncorrected way, with the
  // address and syndrome of the first uncorrected way, else the first
  // corrected way
  function automatic void expect_row_events(input logic [KEY_W-1:0] lookup_key);
    ecc_event_t  value;
    ecc_expect_t entry;
    int          loc;
    int          chosen;
    for (int b = 0; b < NUM_BANKS; b++) begin
      value  = '0;
      chosen = -1;
      for (int w = 0; w < EM_WAYS; w++) begin
        loc = loc_of(b, row_of(b, lookup_key), w);
        if (flips(loc) == 2) begin
          value.uncorrected = 1'b1;
          if (chosen < 0 || flips(chosen) != 2) begin
            chosen = loc;
          end
        end else if (flips(loc) == 1) begin
          value.corrected = 1'b1;
          if (chosen < 0) begin
            chosen = loc;
          end
        end
      end
      if (chosen >= 0) begin
        value.addr        = loc_ecc_addr(chosen);
        value.syndrome    = 10'(flip_syndrome(ENTRY_W, word_t'(flip_mask[chosen])));
        entry.cycle       = cycle;
        entry.event_value = value;
        ecc_q[b].push_back(entry);
      end
    end
  endfunction

  function automatic void expect_word_event(input int loc);
    ecc_expect_t entry;
    if (flips(loc) != 0) begin
      entry.cycle       = cycle;
      entry.event_value = way_event(loc);
      ecc_q[loc_bank(loc)].push_back(entry);
    end
  endfunction

  // Bank 0 before bank 1, lower way first, uncorrectable ways skipped. The
  // events of both rows are expected, and a key software placed must hit.
  function automatic expect_t model_lookup(input logic [KEY_W-1:0] lookup_key);
    expect_t result;
    int      loc;
    int      copies;
    result        = '{default: '0};
    result.check  = 1'b1;
    result.lookup = 1'b1;
    result.key    = lookup_key;
    copies        = 0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int w = 0; w < EM_WAYS; w++) begin
        loc = loc_of(b, row_of(b, lookup_key), w);
        if (flips(loc) < 2 && model_entry[loc].valid && model_entry[loc].key == lookup_key) begin
          copies++;
          if (!result.hit) begin
            result.hit    = 1'b1;
            result.action = model_entry[loc].action;
            result.data   = model_entry[loc].data;
          end
        end
      end
    end
    if (copies > 1) begin
      multi_copy_lookups++;
    end
    expect_row_events(lookup_key);
    if (track_present) begin
      if (present.exists(lookup_key)) begin
        if (!result.hit || result.action != present[lookup_key].action ||
            result.data != present[lookup_key].data) begin
          $display("ERROR cycle %0d: model lost present key %h", cycle, lookup_key);
          errors++;
        end
      end else if (result.hit) begin
        $display("ERROR cycle %0d: model finds absent key %h", cycle, lookup_key);
        errors++;
      end
    end
    return result;
  endfunction

  function automatic void present_add(input em_entry_t entry, input int loc);
    if (!present.exists(entry.key)) begin
      present_keys.push_back(entry.key);
    end
    present[entry.key]     = entry;
    present_loc[entry.key] = loc;
  endfunction

  // ===========================================================================
  // Checks
  // ===========================================================================
  // Every RAM word equals the encoded model entry with its flips
  task automatic check_state();
    logic [CODE_W-1:0] want;
    logic [CODE_W-1:0] got;
    for (int loc = 0; loc < NUM_LOCS; loc++) begin
      want = entry_code(model_entry[loc]) ^ flip_mask[loc];
      got  = ram_word(loc);
      if (got !== want) begin
        $display("ERROR: RAM bank %0d row %0d way %0d is %h, expected %h", loc_bank(loc), loc_row(
                 loc), loc_way(loc), got, want);
        errors++;
      end
    end
  endtask

  // ===========================================================================
  // RAM access
  // ===========================================================================
  function automatic logic [CODE_W-1:0] ram_word(input int loc);
    int row;
    row = loc_row(loc);
    case (loc_bank(
        loc
    ) * EM_WAYS + loc_way(
        loc
    ))
      0: return `TB_EM_RAM(0, 0) [row];
      1: return `TB_EM_RAM(0, 1) [row];
      2: return `TB_EM_RAM(0, 2) [row];
      3: return `TB_EM_RAM(0, 3) [row];
      4: return `TB_EM_RAM(0, 4) [row];
      5: return `TB_EM_RAM(1, 0) [row];
      6: return `TB_EM_RAM(1, 1) [row];
      7: return `TB_EM_RAM(1, 2) [row];
      8: return `TB_EM_RAM(1, 3) [row];
      default: return `TB_EM_RAM(1, 4) [row];
    endcase
  endfunction

  // The bank registers its RAM request, so a request reads its row at the
  // clock edge after the step that issued the next one. A flip waits for that
  // edge, which keeps it behind every request issued before it.
  int                pending_loc [$];
  logic [CODE_W-1:0] pending_mask[$];

  task automatic flip_word(input int loc, input logic [CODE_W-1:0] mask);
    pending_loc.push_back(loc);
    pending_mask.push_back(mask);
  endtask

  always @(posedge clk) begin
    #1;
    while (pending_loc.size() != 0) begin
      flip_now(pending_loc.pop_front(), pending_mask.pop_front());
    end
  end

  task automatic flip_now(input int loc, input logic [CODE_W-1:0] mask);
    int row;
    row = loc_row(loc);
    case (loc_bank(
        loc
    ) * EM_WAYS + loc_way(
        loc
    ))
      0: `TB_EM_RAM(0, 0) [row] = `TB_EM_RAM(0, 0) [row] ^ mask;
      1: `TB_EM_RAM(0, 1) [row] = `TB_EM_RAM(0, 1) [row] ^ mask;
      2: `TB_EM_RAM(0, 2) [row] = `TB_EM_RAM(0, 2) [row] ^ mask;
      3: `TB_EM_RAM(0, 3) [row] = `TB_EM_RAM(0, 3) [row] ^ mask;
      4: `TB_EM_RAM(0, 4) [row] = `TB_EM_RAM(0, 4) [row] ^ mask;
      5: `TB_EM_RAM(1, 0) [row] = `TB_EM_RAM(1, 0) [row] ^ mask;
      6: `TB_EM_RAM(1, 1) [row] = `TB_EM_RAM(1, 1) [row] ^ mask;
      7: `TB_EM_RAM(1, 2) [row] = `TB_EM_RAM(1, 2) [row] ^ mask;
      8: `TB_EM_RAM(1, 3) [row] = `TB_EM_RAM(1, 3) [row] ^ mask;
      default: `TB_EM_RAM(1, 4) [row] = `TB_EM_RAM(1, 4) [row] ^ mask;
    endcase
  endtask

  // ===========================================================================
  // Table hooks of the harness
  // ===========================================================================
  // Injections wait until no scrub can still write its word back
  function automatic bit injection_ready();
    return cycle >= last_scrub + SCRUB_GAP + 1;
  endfunction

  function automatic void store_word(input int loc, input logic [MAINT_DATA_W-1:0] words);
    model_entry[loc].key    = words[0+:KEY_W];
    model_entry[loc].data   = words[WORD_ADATA*32+:ACT_DATA_W];
    model_entry[loc].action = words[WORD_CTRL*32+:ACT_NUM_W];
    model_entry[loc].valid  = words[WORD_CTRL*32+CTRL_VALID];
  endfunction

  function automatic logic [MAINT_DATA_W-1:0] word_data(input int loc);
    return entry_words(read_value(loc));
  endfunction

  function automatic void apply_maint(input maint_t maint, inout expect_t want);
    apply_word_slot(
        loc_of(
        int'(maint.index[IDX_BANK]), int'(maint.index[IDX_ROW_LSB+:9]), int'(maint.index[2:0])),
        maint, want);
  endfunction

  // ===========================================================================
  // Requests
  // ===========================================================================
  function automatic void push_maint(input maint_op_e op, input int loc, input em_entry_t entry);
    req_t req;
    req                = idle_req();
    req.kind           = REQ_MAINT;
    req.maint.op       = op;
    req.maint.table_id = TBL_EM;
    req.maint.stage    = '0;
    req.maint.index    = loc_index(loc);
    if (op == MOP_WRITE) begin
      // Bits outside the entry layout carry noise, which the write ignores
      req.maint.data = entry_words(entry) | (req.maint.data & ~entry_words('1));
    end
    req_q.push_back(req);
    if (op == MOP_SCRUB) begin
      push_idle(SCRUB_GAP);
    end
  endfunction

  function automatic em_entry_t random_entry(input logic [KEY_W-1:0] entry_key);
    em_entry_t entry;
    entry.key    = entry_key;
    entry.action = ACT_NUM_W'(rng.bits(ACT_NUM_W));
    entry.data   = ACT_DATA_W'(rng.bits(ACT_DATA_W));
    entry.valid  = 1'b1;
    return entry;
  endfunction

  function automatic logic [KEY_W-1:0] fresh_key();
    logic [KEY_W-1:0] new_key;
    do begin
      new_key = KEY_W'(rng.bits(KEY_W));
      // Sparse keys now and then, so the hash sees few set bits
      if (rng.chance(5)) begin
        new_key = KEY_W'(1) << rng.below(KEY_W);
      end
    end while (present.exists(
        new_key
    ));
    return new_key;
  endfunction

  function automatic logic [KEY_W-1:0] random_present();
    return present_keys[rng.below(present_keys.size())];
  endfunction

  function automatic int candidate_loc(input logic [KEY_W-1:0] entry_key, input int choice);
    int bank;
    bank = choice / EM_WAYS;
    return loc_of(bank, row_of(bank, entry_key), choice % EM_WAYS);
  endfunction

  // ===========================================================================
  // Cuckoo insert
  // ===========================================================================
  // Breadth-first search from the key's ten ways to a free way; path[0] is
  // where the key goes and each later way takes the key moved out of the one
  // before it.
  function automatic bit find_path(input logic [KEY_W-1:0] new_key, output int path[$]);
    int node_loc   [$];
    int node_parent[$];
    int node_depth [$];
    bit visited    [int];
    int loc;
    int next;
    int bank;
    int node;
    path.delete();
    for (int c = 0; c < NUM_BANKS * EM_WAYS; c++) begin
      loc = candidate_loc(new_key, c);
      node_loc.push_back(loc);
      node_parent.push_back(-1);
      node_depth.push_back(0);
      visited[loc] = 1'b1;
    end
    for (int n = 0; n < node_loc.size() && n < MAX_NODES; n++) begin
      if (!model_entry[node_loc[n]].valid) begin
        node = n;
        while (node >= 0) begin
          path.push_front(node_loc[node]);
          node = node_parent[node];
        end
        return 1'b1;
      end
      if (node_depth[n] + 1 < MAX_PATH) begin
        bank = 1 - loc_bank(node_loc[n]);
        for (int w = 0; w < EM_WAYS; w++) begin
          next = loc_of(bank, row_of(bank, model_entry[node_loc[n]].key), w);
          if (!visited.exists(next)) begin
            visited[next] = 1'b1;
            node_loc.push_back(next);
            node_parent.push_back(n);
            node_depth.push_back(node_depth[n] + 1);
          end
        end
      end
    end
    return 1'b0;
  endfunction

  // Lookups placed between the slots of an insert, leaning on the keys the
  // insert moves
  function automatic void push_race_lookups(input logic [KEY_W-1:0] moved, input int most);
    int count;
    count = int'(rng.below(most + 1));
    for (int i = 0; i < count; i++) begin
      case (rng.below(
          10
      ))
        0, 1, 2, 3, 4: begin
          push_lookup(moved);
          race_lookups++;
        end
        5, 6, 7: push_lookup(random_present());
        default: push_lookup(fresh_key());
      endcase
    end
  endfunction

  // The moves run from the free end of the path back to the key's own way,
  // each a copy over the way the previous move has already vacated
  task automatic cuckoo_insert(input em_entry_t entry, input int lookups);
    int        path  [$];
    em_entry_t moved;
    if (!find_path(entry.key, path)) begin
      $display("ERROR: no cuckoo path for key %h with %0d keys", entry.key, present_keys.size());
      errors++;
      return;
    end
    for (int i = path.size() - 1; i >= 1; i--) begin
      moved = model_entry[path[i-1]];
      push_maint(MOP_WRITE, path[i], moved);
      present_add(moved, path[i]);
      moves++;
      push_race_lookups(moved.key, lookups);
    end
    push_maint(MOP_WRITE, path[0], entry);
    push_race_lookups(entry.key, lookups);
    present_add(entry, path[0]);
    drain_requests();
  endtask

  // The search reads the model, so the queued slots are issued before the
  // next insert looks at the table
  task automatic drain_requests();
    while (req_q.size() != 0) begin
      step();
    end
  endtask

  task automatic fill(input int count, input int lookups);
    for (int i = 0; i < count; i++) begin
      cuckoo_insert(random_entry(fresh_key()), lookups);
    end
  endtask

  // ===========================================================================
  // Scenarios
  // ===========================================================================
  task automatic check_crc();
    logic [31:0] want0;
    logic [31:0] want1;
    for (int i = 0; i < 2000 + KEY_W; i++) begin
      if (i < KEY_W) begin
        crc_key = KEY_W'(1) << i;
      end else if (i == KEY_W) begin
        crc_key = '1;
      end else begin
        crc_key = KEY_W'(rng.bits(KEY_W));
      end
      #1;
      want0 = crc_serial(EM_POLY0, crc_key);
      want1 = crc_serial(EM_POLY1, crc_key);
      if (crc_parallel0 !== want0 || crc_parallel1 !== want1) begin
        $display("ERROR: CRC of %h is %h %h, expected %h %h", crc_key, crc_parallel0,
                 crc_parallel1, want0, want1);
        errors++;
      end
    end
  endtask

  // 80% load through the cuckoo insert, lookups racing every move, then
  // every key and some absent keys looked up back to back
  task automatic run_cuckoo();
    int target;
    target        = (NUM_LOCS * 4) / 5;
    track_present = 1'b1;
    fill(target, 2);
    if (present_keys.size() != target) begin
      $display("ERROR: %0d keys placed, expected %0d", present_keys.size(), target);
      errors++;
    end
    foreach (present_keys[i]) begin
      push_lookup(present_keys[i]);
      if (rng.chance(10)) begin
        push_lookup(fresh_key());
      end
    end
    drain();
    check_state();
    $display("cuckoo: %0d keys in %0d ways, %0d moves", present_keys.size(), NUM_LOCS, moves);
  endtask

  function automatic void push_move_lookups(input logic [KEY_W-1:0] moved_key, input int most);
    int count;
    count = int'(rng.below(most + 1));
    for (int i = 0; i < count; i++) begin
      push_lookup(moved_key);
      race_lookups++;
    end
  endfunction

  // Single moves of one key to another of its free ways, copy before clear,
  // with lookups of that key in the cycles around both slots
  task automatic run_race();
    int                    iterations;
    logic      [KEY_W-1:0] moved_key;
    em_entry_t             entry;
    em_entry_t             cleared;
    int                    from;
    int                    to;
    int                    free_locs  [$];
    track_present = 1'b1;
    fill((NUM_LOCS * 3) / 5, 1);
    iterations = 3000;
    for (int i = 0; i < iterations; i++) begin
      moved_key = random_present();
      entry     = present[moved_key];
      from      = present_loc[moved_key];
      free_locs.delete();
      for (int c = 0; c < NUM_BANKS * EM_WAYS; c++) begin
        if (!model_entry[candidate_loc(moved_key, c)].valid) begin
          free_locs.push_back(candidate_loc(moved_key, c));
        end
      end
      if (free_locs.size() == 0) begin
        continue;
      end
      to = free_locs[rng.below(free_locs.size())];

      // A clear either zeroes the way or keeps the key with valid low
      cleared = '0;
      if (rng.chance(50)) begin
        cleared       = entry;
        cleared.valid = 1'b0;
      end

      push_move_lookups(moved_key, 2);
      push_maint(MOP_WRITE, to, entry);
      push_move_lookups(moved_key, 3);
      push_maint(MOP_WRITE, from, cleared);
      push_move_lookups(moved_key, 2);
      present_loc[moved_key] = to;
      moves++;
      drain_requests();
    end
    drain();
    check_state();
  endtask

  // Random slots over a small key pool, so keys sit in several ways at once
  // with different data and the priority order decides
  task automatic random_traffic(input int count, input int inject_pct);
    int                     loc;
    logic      [ KEY_W-1:0] pool_key;
    em_entry_t              entry;
    logic      [CODE_W-1:0] mask;
    for (int i = 0; i < count; i++) begin
      pool_key = pool[rng.below(POOL_KEYS)];
      loc      = candidate_loc(pool_key, int'(rng.below(NUM_BANKS * EM_WAYS)));
      if (rng.chance(10)) begin
        loc = int'(rng.below(NUM_LOCS));
      end
      case (rng.below(
          20
      ))
        0, 1, 2, 3: begin
          entry = random_entry(pool_key);
          if (rng.chance(15)) begin
            entry.valid = 1'b0;
          end
          push_maint(MOP_WRITE, loc, entry);
        end
        4, 5: push_maint(MOP_READ, loc, '0);
        6: push_maint(MOP_SCRUB, loc, '0);
        7: push_idle(1);
        8: push_lookup(KEY_W'(rng.bits(KEY_W)));
        default: push_lookup(pool_key);
      endcase
      if (rng.chance(inject_pct)) begin
        mask = random_flips();
        inject_q.push_back(candidate_loc(
                           pool[rng.below(POOL_KEYS)], int'(rng.below(NUM_BANKS * EM_WAYS))));
        inject_mask_q.push_back(mask);
      end
      while (req_q.size() > 4) begin
        step();
      end
    end
    drain();
  endtask

  task automatic new_pool();
    for (int i = 0; i < POOL_KEYS; i++) begin
      pool[i] = fresh_key();
    end
  endtask

  // Single and double flips under lookups, reads and scrubs, over a table
  // half filled by the cuckoo insert
  task automatic run_ecc();
    int                loc;
    logic [ KEY_W-1:0] probe;
    logic [CODE_W-1:0] mask;
    track_present = 1'b0;
    fill(NUM_LOCS / 2, 0);
    for (int i = 0; i < 6000; i++) begin
      probe = random_present();
      loc   = present_loc[probe];
      if (rng.chance(30)) begin
        mask = random_flips();
        // Neighbours in the same row too, so one lookup meets several errors
        if (rng.chance(25)) begin
          loc = loc_of(loc_bank(loc), loc_row(loc), int'(rng.below(EM_WAYS)));
        end
        inject_q.push_back(loc);
        inject_mask_q.push_back(mask);
        push_idle(1);
      end
      case (rng.below(
          10
      ))
        0, 1, 2, 3, 4: push_lookup(probe);
        5: push_maint(MOP_READ, loc, '0);
        6, 7: push_maint(MOP_SCRUB, loc, '0);
        8: push_maint(MOP_WRITE, loc, model_entry[loc]);
        default: begin
          push_lookup(probe);
          push_maint(MOP_READ, loc, '0);
          push_lookup(probe);
        end
      endcase
      while (req_q.size() != 0) begin
        step();
      end
    end
    drain();
    check_state();
  endtask

  // Resets in mid-traffic, each followed by the sweep and an access in the
  // first cycle after it
  task automatic run_reset();
    em_entry_t             entry;
    logic      [KEY_W-1:0] first_key;
    track_present = 1'b0;
    for (int r = 0; r < 4; r++) begin
      new_pool();
      random_traffic(300 + int'(rng.below(300)), 3);
      repeat (rng.below(
          4
      )) begin
        push_lookup(pool[rng.below(POOL_KEYS)]);
      end
      push_maint(MOP_WRITE, int'(rng.below(NUM_LOCS)), random_entry(pool[0]));
      push_maint(MOP_SCRUB, int'(rng.below(NUM_LOCS)), '0);
      repeat (1 + rng.below(4)) step();
      reset_dut(1 + rng.below(5));

      // Access in the first cycle after the sweep, and the key behind it
      first_key = fresh_key();
      entry     = random_entry(first_key);
      if (rng.chance(50)) begin
        push_lookup(first_key);
      end
      push_maint(MOP_WRITE, candidate_loc(first_key, int'(rng.below(NUM_BANKS * EM_WAYS))), entry);
      push_lookup(first_key);
      push_maint(MOP_READ, candidate_loc(first_key, 0), '0);
      drain();
      check_state();
    end
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================
  initial begin
    crc_key = '0;
    start_run("cuckoo", 2_000_000);
    case (mode_name)
      "cuckoo": mode = MODE_CUCKOO;
      "race":   mode = MODE_RACE;
      "maint":  mode = MODE_MAINT;
      "ecc":    mode = MODE_ECC;
      "reset":  mode = MODE_RESET;
      default:  unknown_mode();
    endcase
    $display("tb_em: mode %s, %0d rows, seed %0d", mode_name, EM_ROWS, run_seed());

    check_crc();
    reset_dut(3);
    new_pool();

    case (mode)
      MODE_CUCKOO: run_cuckoo();
      MODE_RACE:   run_race();
      MODE_MAINT: begin
        random_traffic(20000, 0);
        check_state();
      end
      MODE_ECC:    run_ecc();
      default:     run_reset();
    endcase

    // Every mode must have exercised what it claims
    if (lookups_checked == 0 || hits_checked == 0 || maint_checked == 0) begin
      $display("ERROR: too few checks (%0d lookups, %0d hits, %0d slots)", lookups_checked,
               hits_checked, maint_checked);
      errors++;
    end
    if (mode == MODE_ECC && (ecc_checked == 0 || injections == 0)) begin
      $display("ERROR: no ECC events checked");
      errors++;
    end
    if ((mode == MODE_RACE || mode == MODE_CUCKOO) &&
        (race_lookups == 0 || moves == 0 || multi_copy_lookups == 0)) begin
      $display("ERROR: no lookups raced a move");
      errors++;
    end
    if (mode == MODE_RESET && resets < 5) begin
      $display("ERROR: only %0d resets", resets);
      errors++;
    end

    $display("tb_em: %0d lookups (%0d hits), %0d slots, %0d ECC events, %0d injections",
             lookups_checked, hits_checked, maint_checked, ecc_checked, injections);
    $display("tb_em: %0d lookups met two copies of their key", multi_copy_lookups);
    $display("tb_em: %0d moves, %0d racing lookups, %0d resets, %0d cycles", moves, race_lookups,
             resets, cycle);
    finish_run();
  end

endmodule
