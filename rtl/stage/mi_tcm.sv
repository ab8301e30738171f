// =============================================================================
// mi_tcm.sv : ternary match entries and result RAM
// =============================================================================

module mi_tcm
  import mi_pkg::*;
  import mi_stage_pkg::*;
#(
    parameter int STAGE = 0
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    // Lookup and maintenance slot, cycle 1
    input  logic                          i_lookup,
    input  logic       [       KEY_W-1:0] i_key,
    input  logic                          i_maint_valid,
    input  maint_t                        i_maint,
    // Results, cycle 5
    output logic                          o_hit,
    output logic       [   ACT_NUM_W-1:0] o_action,
    output logic       [  ACT_DATA_W-1:0] o_data,
    output maint_t                        o_maint,
    // Reset sweep and errors
    input  logic                          i_sweep_active,
    input  logic       [SWEEP_ADDR_W-1:0] i_sweep_addr,
    output ecc_event_t                    o_ecc
);

  localparam int RESULT_W = $bits(tcm_result_t);
  localparam int CODE_W = mi_secded_pkg::secded_code_width(RESULT_W);
  localparam int CHECK_W = mi_secded_pkg::secded_check_width(RESULT_W);
  localparam int ECC_ADDR_W = $bits(o_ecc.addr);
  localparam int ECC_SYNDROME_W = $bits(o_ecc.syndrome);
  localparam int GROUP = 8;
  localparam int GROUP_W = $clog2(GROUP);
  localparam int GROUPS = (TCM_ENTRIES + GROUP - 1) / GROUP;
  localparam int GROUPS_W = (GROUPS > 1) ? $clog2(GROUPS) : 1;

  if (MATCH_LAT != 4) begin : g_latency_check
    $error("mi_tcm: the pipeline is built for MATCH_LAT = 4");
  end

  if (CHECK_W > ECC_SYNDROME_W || TCM_IDX_W > ECC_ADDR_W) begin : g_width_check
    $error("mi_tcm: error event fields too narrow");
  end

  // ===========================================================================
  // Cycle 1: slot decode
  // ===========================================================================
  logic                       entry_maint;
  logic                       result_maint;
  logic                       entry_write;
  logic       [TCM_IDX_W-1:0] maint_index;
  tcm_entry_t                 maint_entry;

  assign entry_maint  = i_maint_valid && (i_maint.table_id == TBL_TCM);
  assign result_maint = i_maint_valid && (i_maint.table_id == TBL_TCM_RES);
  assign entry_write  = entry_maint && (i_maint.op == MOP_WRITE);
  assign maint_index  = i_maint.index[TCM_IDX_W-1:0];

  assign maint_entry  = tcm_entry_from_words(i_maint.data);

  // ===========================================================================
  // Ternary entries
  // ===========================================================================
  // Written at the end of the slot cycle, so a frame one cycle behind the
  // slot compares against the new entry.
  tcm_entry_t [TCM_ENTRIES-1:0] entries_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int e = 0; e < TCM_ENTRIES; e++) begin
        entries_r[e] <= '0;
      end
    end else if (entry_write) begin
      entries_r[maint_index] <= maint_entry;
    end
  end

  // ===========================================================================
  // Cycle 1: compare
  // ===========================================================================
  logic [TCM_ENTRIES-1:0] match;
  logic [TCM_ENTRIES-1:0] match_r;

  for (genvar e = 0; e < TCM_ENTRIES; e++) begin : g_compare
    assign match[e] = entries_r[e].valid &&
        (((i_key ^ entries_r[e].value) & entries_r[e].mask) == '0);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      match_r <= '0;
    end else begin
      match_r <= i_lookup ? match : '0;
    end
  end

  // ===========================================================================
  // Slot pipeline
  // ===========================================================================
  logic   [3:2] result_maint_r;
  maint_t [5:2] maint_r;
  maint_t       maint_entry_filled;
  maint_t       maint_result_filled;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      result_maint_r <= '0;
    end else begin
      result_maint_r <= {result_maint_r[2], result_maint};
    end
  end

  // Entry reads and writes complete in the slot cycle
  always_comb begin
    maint_entry_filled = i_maint;
    if (entry_maint) begin
      maint_entry_filled =
          maint_complete(i_maint, 1'b0, 1'b0, words_from_tcm_entry(entries_r[maint_index]));
    end
  end

  always_ff @(posedge i_clk) begin
    maint_r[2] <= maint_entry_filled;
    maint_r[3] <= maint_r[2];
    maint_r[4] <= maint_result_filled;
    maint_r[5] <= maint_r[4];
  end

  assign o_maint = maint_r[5];

  // ===========================================================================
  // Cycle 2: priority encode
  // ===========================================================================
  // Lowest entry first, in groups of eight so the encoder stays shallow
  logic [GROUPS*GROUP-1:0]              match_padded;
  logic [      GROUPS-1:0]              group_any;
  logic [      GROUPS-1:0][GROUP_W-1:0] group_low;
  logic [    GROUPS_W-1:0]              first_group;
  logic [   TCM_IDX_W-1:0]              winner;
  logic                                 any_match;

  assign match_padded = (GROUPS * GROUP)'(match_r);

  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      group_any[g] = |match_padded[g*GROUP+:GROUP];
      group_low[g] = '0;
      for (int i = GROUP - 1; i >= 0; i--) begin
        if (match_padded[g*GROUP+i]) begin
          group_low[g] = GROUP_W'(i);
        end
      end
    end
    first_group = '0;
    for (int g = GROUPS - 1; g >= 0; g--) begin
      if (group_any[g]) begin
        first_group = GROUPS_W'(g);
      end
    end
    winner    = TCM_IDX_W'({first_group, group_low[first_group]});
    any_match = |group_any;
  end

  // ===========================================================================
  // Cycle 2: result RAM
  // ===========================================================================
  logic                        lookup_read;
  logic                        result_access;
  logic                        result_write;
  logic                        sweep_write;
  logic                        scrub_back;
  logic                        ram_en;
  logic                        ram_we;
  logic        [TCM_IDX_W-1:0] ram_addr;
  tcm_result_t                 enc_result;
  logic        [   CODE_W-1:0] enc_code;
  logic        [   CODE_W-1:0] ram_wdata;
  logic        [   CODE_W-1:0] ram_rdata;
  logic        [TCM_IDX_W-1:0] index3_r;
  logic        [TCM_IDX_W-1:0] index4_r;
  tcm_result_t                 result_r;
  logic                        single_r;
  logic                        double_r;
  logic        [          4:3] scrub_r;

  assign lookup_read = any_match;
  assign result_access = result_maint_r[2] &&
      (maint_r[2].op == MOP_WRITE || maint_r[2].op == MOP_READ || maint_r[2].op == MOP_SCRUB);
  assign result_write = result_access && (maint_r[2].op == MOP_WRITE);
  assign sweep_write = i_sweep_active && (32'(i_sweep_addr) < TCM_ENTRIES);

  // A scrub writes back in the fourth cycle of its slot, which meets the RAM
  // slot of the second empty cycle behind it. Should a lookup or slot use the
  // RAM anyway, it wins and the word is left for the next pass.
  assign scrub_back = scrub_r[4] && single_r && !lookup_read && !result_access && !sweep_write;

  always_comb begin
    ram_en = lookup_read || result_access || scrub_back || sweep_write;
    ram_we = result_write || scrub_back || sweep_write;
    if (sweep_write) begin
      ram_addr = TCM_IDX_W'(i_sweep_addr);
    end else if (result_access) begin
      ram_addr = maint_r[2].index[TCM_IDX_W-1:0];
    end else if (scrub_back) begin
      ram_addr = index4_r;
    end else begin
      ram_addr = winner;
    end
    enc_result = scrub_back ? result_r : tcm_result_from_words(maint_r[2].data);
  end

  assign ram_wdata = sweep_write ? '0 : enc_code;

  mi_secded_enc #(
      .DATA_W(RESULT_W)
  ) u_enc (
      .i_data(enc_result),
      .o_code(enc_code)
  );

  mi_ram_1p #(
      .WORDS(TCM_ENTRIES),
      .WIDTH(CODE_W)
  ) u_ram (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (ram_en),
      .i_we   (ram_we),
      .i_addr (ram_addr),
      .i_wdata(ram_wdata),
      .o_rdata(ram_rdata)
  );

  // ===========================================================================
  // Cycle 3: check and correct
  // ===========================================================================
  logic                      read_r;
  logic                      hit3_r;
  logic                      hit4_r;
  tcm_result_t               dec_result;
  logic                      dec_single;
  logic                      dec_double;
  logic        [CHECK_W-1:0] dec_syndrome;
  logic        [CHECK_W-1:0] syndrome_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_r  <= 1'b0;
      hit3_r  <= 1'b0;
      hit4_r  <= 1'b0;
      scrub_r <= '0;
    end else begin
      read_r     <= ram_en && !ram_we;
      hit3_r     <= lookup_read;
      hit4_r     <= hit3_r;
      scrub_r[3] <= result_access && (maint_r[2].op == MOP_SCRUB);
      scrub_r[4] <= scrub_r[3];
    end
  end

  always_ff @(posedge i_clk) begin
    index3_r <= ram_addr;
    index4_r <= index3_r;
  end

  mi_secded_dec #(
      .DATA_W(RESULT_W)
  ) u_dec (
      .i_code    (ram_rdata),
      .o_data    (dec_result),
      .o_single  (dec_single),
      .o_double  (dec_double),
      .o_syndrome(dec_syndrome)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      single_r <= 1'b0;
      double_r <= 1'b0;
    end else begin
      single_r <= read_r && dec_single;
      double_r <= read_r && dec_double;
    end
  end

  always_ff @(posedge i_clk) begin
    result_r   <= dec_result;
    syndrome_r <= dec_syndrome;
  end

  always_comb begin
    maint_result_filled = maint_r[3];
    if (result_maint_r[3]) begin
      maint_result_filled = maint_complete(maint_r[3], read_r && dec_single, read_r && dec_double,
                                           words_from_tcm_result(dec_result));
    end
  end

  // ===========================================================================
  // Cycle 4: result and error event
  // ===========================================================================
  logic                        hit_r;
  logic       [ ACT_NUM_W-1:0] action_r;
  logic       [ACT_DATA_W-1:0] data_r;
  ecc_event_t                  ecc_nxt;
  ecc_event_t                  ecc_r;

  always_comb begin
    ecc_nxt             = '0;
    ecc_nxt.corrected   = single_r;
    ecc_nxt.uncorrected = double_r;
    ecc_nxt.addr        = ECC_ADDR_W'(index4_r);
    ecc_nxt.syndrome    = ECC_SYNDROME_W'(syndrome_r);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hit_r <= 1'b0;
      ecc_r <= '0;
    end else begin
      hit_r <= hit4_r && !double_r;
      ecc_r <= ecc_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    action_r <= result_r.action;
    data_r   <= result_r.data;
  end

  assign o_hit    = hit_r;
  assign o_action = action_r;
  assign o_data   = data_r;
  assign o_ecc    = ecc_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  logic [2:1] scrub_slot_r;
  logic       lookup_r;
  logic [4:2] maint_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scrub_slot_r  <= '0;
      lookup_r      <= 1'b0;
      maint_valid_r <= '0;
    end else begin
      scrub_slot_r  <= {scrub_slot_r[1], i_maint_valid && (i_maint.op == MOP_SCRUB)};
      lookup_r      <= i_lookup;
      maint_valid_r <= {maint_valid_r[3:2], i_maint_valid};
    end
  end

  a_slot_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_lookup && i_maint_valid))
  else $error("mi_tcm: lookup and maintenance slot in one cycle");

  a_scrub_cycles_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      scrub_slot_r != '0 |-> !i_lookup && !i_maint_valid)
  else $error("mi_tcm: slot inside the three cycles of a scrub");

  a_sweep_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_sweep_active |-> !i_lookup && !i_maint_valid)
  else $error("mi_tcm: access during the reset sweep");

  a_maint_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_maint_valid |-> (entry_maint || result_maint) && 32'(i_maint.stage) == STAGE)
  else $error("mi_tcm: maintenance slot for another table");

  a_maint_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_maint_valid |-> 32'(i_maint.index) < TCM_ENTRIES)
  else $error("mi_tcm: maintenance index out of range");

  a_ram_one_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {lookup_read, result_access, scrub_r[4] && single_r, sweep_write}
  ))
  else $error("mi_tcm: result RAM accessed twice in one cycle");

  a_one_winner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      any_match |-> match_r[winner] && (match_r & ((TCM_ENTRIES'(1) << winner) - 1'b1)) == '0)
  else $error("mi_tcm: winner is not the lowest matching entry");

  a_hit_needs_lookup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) match_r != '0 |-> lookup_r)
  else $error("mi_tcm: match without a lookup");

  a_maint_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) maint_valid_r[4] |=> o_maint.done)
  else $error("mi_tcm: maintenance slot left without done");

endmodule
