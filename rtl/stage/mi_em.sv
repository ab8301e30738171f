// =============================================================================
// mi_em.sv : two-bank cuckoo exact-match table
// =============================================================================

module mi_em
  import mi_pkg::*;
  import mi_stage_pkg::*;
#(
    parameter int STAGE = 0
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    // Lookup and maintenance slot, cycle 0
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
    output ecc_event_t [    EM_BANKS-1:0] o_ecc
);

  localparam int WAY_W = $clog2(EM_WAYS);
  localparam int WINNERS = EM_BANKS * EM_WAYS;

  if (MATCH_LAT != 4) begin : g_latency_check
    $error("mi_em: the pipeline is built for MATCH_LAT = 4");
  end

  // ===========================================================================
  // Cycle 0: slot decode
  // ===========================================================================
  logic      [EM_BANKS-1:0] bank_maint;
  logic      [EM_ROW_W-1:0] maint_row;
  logic      [   WAY_W-1:0] maint_way;
  em_entry_t                maint_entry;

  always_comb begin
    for (int b = 0; b < EM_BANKS; b++) begin
      bank_maint[b] = i_maint_valid && (32'(i_maint.index[EM_IDX_BANK]) == b);
    end
    maint_row   = i_maint.index[EM_IDX_ROW_LSB+:EM_ROW_W];
    maint_way   = i_maint.index[EM_IDX_WAY_LSB+:WAY_W];
    maint_entry = em_entry_from_words(i_maint.data);
  end

  // ===========================================================================
  // Slot pipeline
  // ===========================================================================
  logic   [4:1]            maint_valid_r;
  maint_t [5:1]            maint_r;
  logic   [3:1][KEY_W-1:0] key_r;
  maint_t                  maint_filled;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      maint_valid_r <= '0;
    end else begin
      maint_valid_r <= {maint_valid_r[3:1], i_maint_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    key_r[1]   <= i_key;
    key_r[2]   <= key_r[1];
    key_r[3]   <= key_r[2];
    maint_r[1] <= i_maint;
    maint_r[2] <= maint_r[1];
    maint_r[3] <= maint_r[2];
    maint_r[4] <= maint_filled;
    maint_r[5] <= maint_r[4];
  end

  // ===========================================================================
  // Banks
  // ===========================================================================
  em_entry_t  [EM_BANKS-1:0]                              read_entry;
  logic       [EM_BANKS-1:0]                              read_single;
  logic       [EM_BANKS-1:0]                              read_double;
  logic       [EM_BANKS-1:0][EM_WAYS-1:0]                 way_hit;
  logic       [EM_BANKS-1:0][EM_WAYS-1:0][ ACT_NUM_W-1:0] way_action;
  logic       [EM_BANKS-1:0][EM_WAYS-1:0][ACT_DATA_W-1:0] way_data;
  ecc_event_t [EM_BANKS-1:0]                              bank_ecc;

  for (genvar b = 0; b < EM_BANKS; b++) begin : g_bank
    mi_em_bank #(
        .POLY((b == 0) ? EM_POLY0 : EM_POLY1)
    ) u_bank (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_lookup      (i_lookup),
        .i_key         (i_key),
        .i_maint_valid (bank_maint[b]),
        .i_maint_op    (i_maint.op),
        .i_maint_row   (maint_row),
        .i_maint_way   (maint_way),
        .i_maint_entry (maint_entry),
        .i_sweep_active(i_sweep_active),
        .i_sweep_addr  (i_sweep_addr),
        .i_compare_key (key_r[3]),
        .o_read_entry  (read_entry[b]),
        .o_read_single (read_single[b]),
        .o_read_double (read_double[b]),
        .o_hit         (way_hit[b]),
        .o_action      (way_action[b]),
        .o_data        (way_data[b]),
        .o_ecc         (bank_ecc[b])
    );
  end

  assign o_ecc = bank_ecc;

  // ===========================================================================
  // Cycle 3: maintenance result
  // ===========================================================================
  logic      read_bank;
  em_entry_t read_word;

  assign read_bank = maint_r[3].index[EM_IDX_BANK];
  assign read_word = read_entry[read_bank];

  always_comb begin
    maint_filled = maint_r[3];
    if (maint_valid_r[3]) begin
      maint_filled = maint_complete(maint_r[3], read_single[read_bank], read_double[read_bank],
                                    words_from_em_entry(read_word));
    end
  end

  assign o_maint = maint_r[5];

  // ===========================================================================
  // Cycle 4: winner select
  // ===========================================================================
  // Bank 0 comes first, then the lower way
  logic [   WINNERS-1:0]                 hits;
  logic [   WINNERS-1:0]                 winner;
  logic [   WINNERS-1:0][ ACT_NUM_W-1:0] hit_action;
  logic [   WINNERS-1:0][ACT_DATA_W-1:0] hit_data;
  logic [ ACT_NUM_W-1:0]                 action_nxt;
  logic [ACT_DATA_W-1:0]                 data_nxt;
  logic                                  hit_r;
  logic [ ACT_NUM_W-1:0]                 action_r;
  logic [ACT_DATA_W-1:0]                 data_r;

  assign hits       = way_hit;
  assign hit_action = way_action;
  assign hit_data   = way_data;

  always_comb begin
    logic taken;
    taken      = 1'b0;
    action_nxt = '0;
    data_nxt   = '0;
    for (int i = 0; i < WINNERS; i++) begin
      winner[i] = hits[i] && !taken;
      taken     = taken || hits[i];
    end
    for (int i = 0; i < WINNERS; i++) begin
      action_nxt = action_nxt | (hit_action[i] & {ACT_NUM_W{winner[i]}});
      data_nxt   = data_nxt | (hit_data[i] & {ACT_DATA_W{winner[i]}});
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hit_r <= 1'b0;
    end else begin
      hit_r <= (hits != '0);
    end
  end

  always_ff @(posedge i_clk) begin
    action_r <= action_nxt;
    data_r   <= data_nxt;
  end

  assign o_hit    = hit_r;
  assign o_action = action_r;
  assign o_data   = data_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  logic [3:2] scrub_r;
  logic [4:1] lookup_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scrub_r  <= '0;
      lookup_r <= '0;
    end else begin
      scrub_r  <= {scrub_r[2], i_maint_valid && (i_maint.op == MOP_SCRUB)};
      lookup_r <= {lookup_r[3:1], i_lookup};
    end
  end

  a_slot_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_lookup && i_maint_valid))
  else $error("mi_em: lookup and maintenance slot in one cycle");

  a_scrub_cycles_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      scrub_r != '0 |-> !i_lookup && !i_maint_valid)
  else $error("mi_em: slot inside the three cycles of a scrub");

  a_sweep_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_sweep_active |-> !i_lookup && !i_maint_valid)
  else $error("mi_em: access during the reset sweep");

  a_maint_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_maint_valid |-> i_maint.table_id == TBL_EM && 32'(i_maint.stage) == STAGE)
  else $error("mi_em: maintenance slot for another table");

  a_maint_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_maint_valid |-> 32'(i_maint.index[EM_IDX_ROW_LSB+:EM_IDX_ROW_W]) < EM_ROWS &&
          32'(maint_way) < EM_WAYS && i_maint.index[EM_IDX_ROW_LSB-1:WAY_W] == '0)
  else $error("mi_em: maintenance index out of range");

  a_one_winner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(winner))
  else $error("mi_em: more than one winning way");

  a_hit_needs_lookup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hits != '0 |-> lookup_r[4])
  else $error("mi_em: way hit without a lookup");

  a_maint_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) maint_valid_r[4] |=> o_maint.done)
  else $error("mi_em: maintenance slot left without done");

endmodule
