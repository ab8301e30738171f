// =============================================================================
// mi_em_bank.sv : one exact-match bank of five way RAMs
// =============================================================================

module mi_em_bank
  import mi_pkg::*;
  import mi_stage_pkg::*;
#(
    parameter  logic [31:0] POLY    = EM_POLY0,
    localparam int          WAY_W   = $clog2(EM_WAYS),
    localparam int          ENTRY_W = $bits(em_entry_t)
) (
    input  logic                                          i_clk,
    input  logic                                          i_rst_n,
    // RAM request, cycle 0
    input  logic                                          i_lookup,
    input  logic       [       KEY_W-1:0]                 i_key,
    input  logic                                          i_maint_valid,
    input  maint_op_e                                     i_maint_op,
    input  logic       [    EM_ROW_W-1:0]                 i_maint_row,
    input  logic       [       WAY_W-1:0]                 i_maint_way,
    input  em_entry_t                                     i_maint_entry,
    input  logic                                          i_sweep_active,
    input  logic       [SWEEP_ADDR_W-1:0]                 i_sweep_addr,
    // Compare and maintenance read, cycle 3
    input  logic       [       KEY_W-1:0]                 i_compare_key,
    output em_entry_t                                     o_read_entry,
    output logic                                          o_read_single,
    output logic                                          o_read_double,
    // Way results, cycle 4
    output logic       [     EM_WAYS-1:0]                 o_hit,
    output logic       [     EM_WAYS-1:0][ ACT_NUM_W-1:0] o_action,
    output logic       [     EM_WAYS-1:0][ACT_DATA_W-1:0] o_data,
    output ecc_event_t                                    o_ecc
);

  localparam int CODE_W = mi_secded_pkg::secded_code_width(ENTRY_W);
  localparam int CHECK_W = mi_secded_pkg::secded_check_width(ENTRY_W);
  localparam int ECC_ADDR_W = $bits(o_ecc.addr);
  localparam int ECC_SYNDROME_W = $bits(o_ecc.syndrome);

  // ===========================================================================
  // Cycle 0: row hash and request decode
  // ===========================================================================
  logic [EM_ROW_W-1:0]               lookup_row;
  logic                              maint_access;
  logic                              sweep_write;
  logic                              slot_access;
  logic [ EM_WAYS-1:0]               maint_way_hit;
  logic [ EM_WAYS-1:0]               way_en_nxt;
  logic [ EM_WAYS-1:0]               way_we_nxt;
  logic [ EM_WAYS-1:0]               way_load;
  logic [EM_ROW_W-1:0]               addr_nxt;

  logic [         2:1]               scrub_r;
  logic [         3:1][EM_ROW_W-1:0] row_r;
  logic [         3:1][   WAY_W-1:0] way_r;
  logic [ EM_WAYS-1:0]               single_r;

  mi_crc #(
      .POLY (POLY),
      .IN_W (KEY_W),
      .OUT_W(EM_ROW_W)
  ) u_crc (
      .i_data(i_key),
      .o_crc (lookup_row)
  );

  assign maint_access = i_maint_valid && (i_maint_op == MOP_WRITE || i_maint_op == MOP_READ ||
                                          i_maint_op == MOP_SCRUB);
  assign sweep_write = i_sweep_active && (32'(i_sweep_addr) < EM_ROWS);
  assign slot_access = i_lookup || i_maint_valid || sweep_write;

  for (genvar w = 0; w < EM_WAYS; w++) begin : g_request
    assign maint_way_hit[w] = maint_access && (32'(i_maint_way) == w);
    assign way_en_nxt[w] = i_lookup || maint_way_hit[w] || sweep_write;
    assign way_we_nxt[w] = (maint_way_hit[w] && (i_maint_op == MOP_WRITE)) || sweep_write;
    assign way_load[w] = way_en_nxt[w] || scrub_r[2];
  end

  // The scrub row is the fallback, so a slot that meets a scrub write-back
  // takes the address.
  always_comb begin
    if (sweep_write) begin
      addr_nxt = EM_ROW_W'(i_sweep_addr);
    end else if (maint_access) begin
      addr_nxt = i_maint_row;
    end else if (i_lookup) begin
      addr_nxt = lookup_row;
    end else begin
      addr_nxt = row_r[2];
    end
  end

  // ===========================================================================
  // Cycle 1: RAM ports
  // ===========================================================================
  // Each way has its own copy of the request registers, so no address net
  // reaches more than one way's macros. The copies load under different
  // enables, which keeps synthesis from merging them.
  logic      [EM_WAYS-1:0]               way_en_r;
  logic      [EM_WAYS-1:0]               way_we_r;
  logic      [EM_WAYS-1:0][EM_ROW_W-1:0] way_addr_r;
  logic                                  sweep_r;
  logic                                  scrub_select_r;
  em_entry_t                             maint_entry_r;
  em_entry_t [EM_WAYS-1:0]               entry_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      way_en_r       <= '0;
      way_we_r       <= '0;
      sweep_r        <= 1'b0;
      scrub_select_r <= 1'b0;
    end else begin
      way_en_r       <= way_en_nxt;
      way_we_r       <= way_we_nxt;
      sweep_r        <= sweep_write;
      scrub_select_r <= scrub_r[2] && !slot_access;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int w = 0; w < EM_WAYS; w++) begin
      if (way_load[w]) begin
        way_addr_r[w] <= addr_nxt;
      end
    end
    maint_entry_r <= i_maint_entry;
  end

  // A scrub writes back in its third cycle, which the header path keeps
  // empty. Should a slot use the RAMs anyway, the slot wins and the word is
  // left for the next pass.
  logic                                scrub_back;
  logic      [EM_WAYS-1:0]             scrub_way_hit;
  logic      [EM_WAYS-1:0]             ram_en;
  logic      [EM_WAYS-1:0]             ram_we;
  em_entry_t                           enc_entry;
  logic      [ CODE_W-1:0]             enc_code;
  logic      [ CODE_W-1:0]             ram_wdata;
  logic      [EM_WAYS-1:0][CODE_W-1:0] ram_rdata;

  assign scrub_back = scrub_select_r && single_r[way_r[3]];

  for (genvar w = 0; w < EM_WAYS; w++) begin : g_select
    assign scrub_way_hit[w] = scrub_back && (32'(way_r[3]) == w);
    assign ram_en[w] = way_en_r[w] || scrub_way_hit[w];
    assign ram_we[w] = way_we_r[w] || scrub_way_hit[w];
  end

  assign enc_entry = scrub_select_r ? entry_r[way_r[3]] : maint_entry_r;

  mi_secded_enc #(
      .DATA_W(ENTRY_W)
  ) u_enc (
      .i_data(enc_entry),
      .o_code(enc_code)
  );

  assign ram_wdata = sweep_r ? '0 : enc_code;

  // ===========================================================================
  // Way RAMs
  // ===========================================================================
  for (genvar w = 0; w < EM_WAYS; w++) begin : g_way
    mi_ram_1p #(
        .WORDS(EM_ROWS),
        .WIDTH(CODE_W)
    ) u_ram (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_en   (ram_en[w]),
        .i_we   (ram_we[w]),
        .i_addr (way_addr_r[w]),
        .i_wdata(ram_wdata),
        .o_rdata(ram_rdata[w])
    );
  end

  // ===========================================================================
  // Cycle 2: check and correct
  // ===========================================================================
  logic      [EM_WAYS-1:0]              read_r;
  logic      [EM_WAYS-1:0]              double_r;
  logic      [EM_WAYS-1:0][CHECK_W-1:0] syndrome_r;
  em_entry_t [EM_WAYS-1:0]              dec_entry;
  logic      [EM_WAYS-1:0]              dec_single;
  logic      [EM_WAYS-1:0]              dec_double;
  logic      [EM_WAYS-1:0][CHECK_W-1:0] dec_syndrome;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_r  <= '0;
      scrub_r <= '0;
    end else begin
      read_r     <= ram_en & ~ram_we;
      scrub_r[1] <= maint_access && (i_maint_op == MOP_SCRUB);
      scrub_r[2] <= scrub_r[1];
    end
  end

  always_ff @(posedge i_clk) begin
    row_r[1] <= addr_nxt;
    row_r[2] <= row_r[1];
    row_r[3] <= row_r[2];
    way_r[1] <= i_maint_way;
    way_r[2] <= way_r[1];
    way_r[3] <= way_r[2];
  end

  for (genvar w = 0; w < EM_WAYS; w++) begin : g_check
    mi_secded_dec #(
        .DATA_W(ENTRY_W)
    ) u_dec (
        .i_code    (ram_rdata[w]),
        .o_data    (dec_entry[w]),
        .o_single  (dec_single[w]),
        .o_double  (dec_double[w]),
        .o_syndrome(dec_syndrome[w])
    );
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      single_r <= '0;
      double_r <= '0;
    end else begin
      single_r <= read_r & dec_single;
      double_r <= read_r & dec_double;
    end
  end

  always_ff @(posedge i_clk) begin
    entry_r    <= dec_entry;
    syndrome_r <= dec_syndrome;
  end

  // ===========================================================================
  // Cycle 3: key compare
  // ===========================================================================
  logic                               lookup_r1;
  logic                               lookup_r2;
  logic                               lookup_r3;
  logic [EM_WAYS-1:0]                 hit_nxt;
  logic [EM_WAYS-1:0]                 hit_r;
  logic [EM_WAYS-1:0][ ACT_NUM_W-1:0] action_r;
  logic [EM_WAYS-1:0][ACT_DATA_W-1:0] data_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lookup_r1 <= 1'b0;
      lookup_r2 <= 1'b0;
      lookup_r3 <= 1'b0;
      hit_r     <= '0;
    end else begin
      lookup_r1 <= i_lookup;
      lookup_r2 <= lookup_r1;
      lookup_r3 <= lookup_r2;
      hit_r     <= hit_nxt;
    end
  end

  for (genvar w = 0; w < EM_WAYS; w++) begin : g_compare
    assign hit_nxt[w] = lookup_r3 && entry_r[w].valid && !double_r[w] &&
        (entry_r[w].key == i_compare_key);
  end

  always_ff @(posedge i_clk) begin
    for (int w = 0; w < EM_WAYS; w++) begin
      action_r[w] <= entry_r[w].action;
      data_r[w]   <= entry_r[w].data;
    end
  end

  assign o_hit    = hit_r;
  assign o_action = action_r;
  assign o_data   = data_r;

  assign o_read_entry  = entry_r[way_r[3]];
  assign o_read_single = single_r[way_r[3]];
  assign o_read_double = double_r[way_r[3]];

  // ===========================================================================
  // Cycle 3: error event
  // ===========================================================================
  // One event per bank and cycle. An uncorrected way is reported ahead of a
  // corrected one, and the lower way first.
  ecc_event_t ecc_nxt;
  ecc_event_t ecc_r;
  logic       found;

  always_comb begin
    ecc_nxt             = '0;
    ecc_nxt.corrected   = |single_r;
    ecc_nxt.uncorrected = |double_r;
    found               = 1'b0;
    for (int w = 0; w < EM_WAYS; w++) begin
      if (!found && (double_r[w] || (single_r[w] && double_r == '0))) begin
        found                                  = 1'b1;
        ecc_nxt.addr[EM_IDX_ROW_LSB+:EM_ROW_W] = row_r[3];
        ecc_nxt.addr[EM_IDX_WAY_LSB+:WAY_W]    = WAY_W'(w);
        ecc_nxt.syndrome                       = ECC_SYNDROME_W'(syndrome_r[w]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ecc_r <= '0;
    end else begin
      ecc_r <= ecc_nxt;
    end
  end

  assign o_ecc = ecc_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  for (genvar w = 0; w < EM_WAYS; w++) begin : g_assert
    a_one_access :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        {i_lookup, maint_way_hit[w], sweep_write}
    ))
    else $error("mi_em_bank: way %0d requested twice in one cycle", w);

    a_scrub_alone :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) scrub_way_hit[w] |-> !way_en_r[w])
    else $error("mi_em_bank: way %0d scrub write-back meets an access", w);

    a_way_copy :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) ram_en[w] |-> way_addr_r[w] == row_r[1])
    else $error("mi_em_bank: way %0d address copy differs from the bank row", w);
  end

  a_scrub_back_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      scrub_r[2] |-> !i_lookup && !i_maint_valid && !i_sweep_active)
  else $error("mi_em_bank: scrub write-back cycle is not free");

  a_maint_op :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_maint_valid |-> maint_access)
  else $error("mi_em_bank: unknown maintenance operation");

  a_way_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      maint_access |-> 32'(i_maint_way) < EM_WAYS)
  else $error("mi_em_bank: maintenance way out of range");

  if (CHECK_W > ECC_SYNDROME_W || EM_IDX_ROW_LSB + EM_ROW_W > ECC_ADDR_W) begin : g_width_check
    $error("mi_em_bank: error event fields too narrow");
  end

endmodule
