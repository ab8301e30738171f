// =============================================================================
// mi_act.sv : action programs and container operations
// =============================================================================

module mi_act
  import mi_pkg::*;
  import mi_stage_pkg::*;
(
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    // Program read, cycle 5
    input  logic                             i_read,
    input  logic       [      ACT_NUM_W-1:0] i_action,
    input  logic                             i_maint_valid,
    input  maint_t                           i_maint,
    // Operands, cycle 6
    input  src_space_t                       i_src,
    input  logic       [     ACT_DATA_W-1:0] i_data,
    input  logic                             i_hit,
    output logic                             o_sal_enable,
    output logic       [SAL_INSTR_SEL_W-1:0] o_sal_instr,
    // Results, cycle 7
    output logic       [       NUM_CONT-1:0] o_write,
    output hv_t                              o_value,
    output logic                             o_ctrl_write,
    output ctrl_t                            o_ctrl,
    output logic       [   MAINT_DATA_W-1:0] o_maint_data,
    output logic                             o_maint_single,
    output logic                             o_maint_double,
    // Reset sweep and errors
    input  logic                             i_sweep_active,
    input  logic       [   SWEEP_ADDR_W-1:0] i_sweep_addr,
    output ecc_event_t                       o_ecc
);

  localparam int PROG_W = $bits(act_prog_t);
  localparam int CODE_W = mi_secded_pkg::secded_code_width(PROG_W);
  localparam int CHECK_W = mi_secded_pkg::secded_check_width(PROG_W);
  localparam int ECC_ADDR_W = $bits(o_ecc.addr);
  localparam int ECC_SYNDROME_W = $bits(o_ecc.syndrome);

  // ===========================================================================
  // Program RAM, cycle 5
  // ===========================================================================
  logic                      ram_en;
  logic                      ram_we;
  logic      [ACT_IDX_W-1:0] ram_addr;
  act_prog_t                 enc_prog;
  logic      [   CODE_W-1:0] enc_code;
  logic      [   CODE_W-1:0] ram_wdata;
  logic      [   CODE_W-1:0] ram_rdata;
  logic                      maint_write;
  logic                      maint_read;
  logic                      sweep_write;
  logic                      scrub_back_r;
  logic      [ACT_IDX_W-1:0] scrub_index_r;
  act_prog_t                 scrub_prog_r;
  logic                      scrub_back;

  assign maint_write = i_maint_valid && (i_maint.op == MOP_WRITE);
  assign maint_read  = i_maint_valid && (i_maint.op != MOP_WRITE);
  assign sweep_write = i_sweep_active && (32'(i_sweep_addr) < ACT_PROGS);

  // A scrub writes back in its third cycle, which the header path keeps
  // empty. Should a slot use the port anyway, the slot wins and the word is
  // left for the next pass.
  assign scrub_back  = scrub_back_r && !i_read && !i_maint_valid;

  always_comb begin
    enc_prog = scrub_back ? scrub_prog_r : prog_from_words(i_maint.data);
    ram_en   = i_read || i_maint_valid || scrub_back || sweep_write;
    ram_we   = maint_write || scrub_back || sweep_write;
    if (sweep_write) begin
      ram_addr = ACT_IDX_W'(i_sweep_addr);
    end else if (i_maint_valid) begin
      ram_addr = i_maint.index[ACT_IDX_W-1:0];
    end else if (i_read) begin
      ram_addr = i_action[ACT_IDX_W-1:0];
    end else begin
      ram_addr = scrub_index_r;
    end
  end

  assign ram_wdata = sweep_write ? '0 : enc_code;

  mi_secded_enc #(
      .DATA_W(PROG_W)
  ) u_enc (
      .i_data(enc_prog),
      .o_code(enc_code)
  );

  mi_ram_1p #(
      .WORDS(ACT_PROGS),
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
  // Decode, cycle 6
  // ===========================================================================
  logic                      read_r;
  logic                      maint_read_r;
  logic                      maint_scrub_r;
  logic      [ACT_IDX_W-1:0] index_r;
  act_prog_t                 prog;
  logic                      prog_single;
  logic                      prog_double;
  logic      [  CHECK_W-1:0] prog_syndrome;
  logic                      prog_ok;
  logic      [PRED_BITS-1:0] pred_bits;
  ctrl_t                     ctrl_in;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_r        <= 1'b0;
      maint_read_r  <= 1'b0;
      maint_scrub_r <= 1'b0;
    end else begin
      read_r        <= i_read && !i_maint_valid;
      maint_read_r  <= maint_read;
      maint_scrub_r <= i_maint_valid && (i_maint.op == MOP_SCRUB);
    end
  end

  always_ff @(posedge i_clk) begin
    index_r <= i_maint_valid ? i_maint.index[ACT_IDX_W-1:0] : i_action[ACT_IDX_W-1:0];
  end

  mi_secded_dec #(
      .DATA_W(PROG_W)
  ) u_dec (
      .i_code    (ram_rdata),
      .o_data    (prog),
      .o_single  (prog_single),
      .o_double  (prog_double),
      .o_syndrome(prog_syndrome)
  );

  assign prog_ok      = read_r && !prog_double;
  assign ctrl_in      = ctrl_t'(i_src[MD_CTRL][CTRL_W-1:0]);
  assign pred_bits    = ctrl_in.pred;
  assign o_sal_enable = prog_ok && prog.sal_enable;
  assign o_sal_instr  = prog.sal_instr;

  // ===========================================================================
  // Operations, cycle 6 to 7
  // ===========================================================================
  logic  [NUM_OPS-1:0]                 op_write_r;
  logic  [NUM_OPS-1:0]                 op_ctrl_r;
  logic  [NUM_OPS-1:0][CONT_IDX_W-1:0] op_dst_r;
  logic  [NUM_OPS-1:0][    CONT_W-1:0] op_result;
  logic  [NUM_OPS-1:0][    CTRL_W-1:0] op_ctrl_mask;
  logic  [NUM_OPS-1:0][    CTRL_W-1:0] op_ctrl_value;
  ctrl_t                               ctrl_in_r;

  for (genvar i = 0; i < NUM_OPS; i++) begin : g_op
    mi_act_op u_op (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_prog_ok   (prog_ok),
        .i_op        (prog.ops[i]),
        .i_hit       (i_hit),
        .i_pred_bits (pred_bits),
        .i_src       (i_src),
        .i_data      (i_data),
        .o_write     (op_write_r[i]),
        .o_ctrl      (op_ctrl_r[i]),
        .o_dst       (op_dst_r[i]),
        .o_result    (op_result[i]),
        .o_ctrl_mask (op_ctrl_mask[i]),
        .o_ctrl_value(op_ctrl_value[i])
    );
  end

  always_ff @(posedge i_clk) begin
    ctrl_in_r <= ctrl_in;
  end

  // ===========================================================================
  // Write-back merge, cycle 7
  // ===========================================================================
  // Higher-numbered operation wins, as a one-hot select per container
  logic [NUM_CONT-1:0][NUM_OPS-1:0] targets;
  logic [NUM_CONT-1:0][NUM_OPS-1:0] winner;

  always_comb begin
    for (int c = 0; c < NUM_CONT; c++) begin
      for (int i = 0; i < NUM_OPS; i++) begin
        targets[c][i] = op_write_r[i] && (32'(op_dst_r[i]) == c);
      end
      for (int i = 0; i < NUM_OPS; i++) begin
        winner[c][i] = targets[c][i] && ((targets[c] >> (i + 1)) == '0);
      end
    end
  end

  always_comb begin
    o_value = '0;
    for (int c = 0; c < NUM_CONT; c++) begin
      o_write[c] = |targets[c];
      for (int i = 0; i < NUM_OPS; i++) begin
        o_value[c] = o_value[c] | (op_result[i] & {CONT_W{winner[c][i]}});
      end
    end
  end

  // Control word from the highest CTRL operation
  logic  [NUM_OPS-1:0] ctrl_winner;
  ctrl_t               ctrl_value;

  always_comb begin
    ctrl_value = '0;
    for (int i = 0; i < NUM_OPS; i++) begin
      ctrl_winner[i] = op_ctrl_r[i] && ((op_ctrl_r >> (i + 1)) == '0);
      ctrl_value = ctrl_value | (((ctrl_in_r & ~op_ctrl_mask[i]) |
                                  (op_ctrl_value[i] & op_ctrl_mask[i])) &
                                 {CTRL_W{ctrl_winner[i]}});
    end
  end

  assign o_ctrl_write = |op_ctrl_r;
  assign o_ctrl       = ctrl_value;

  // ===========================================================================
  // Maintenance and errors, cycle 6 to 7
  // ===========================================================================
  logic       [MAINT_DATA_W-1:0] maint_data_r;
  logic                          maint_single_r;
  logic                          maint_double_r;
  ecc_event_t                    ecc_nxt;
  ecc_event_t                    ecc_r;

  always_comb begin
    ecc_nxt             = '0;
    ecc_nxt.corrected   = (read_r || maint_read_r) && prog_single;
    ecc_nxt.uncorrected = (read_r || maint_read_r) && prog_double;
    ecc_nxt.addr        = ECC_ADDR_W'(index_r);
    ecc_nxt.syndrome    = ECC_SYNDROME_W'(prog_syndrome);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scrub_back_r   <= 1'b0;
      maint_single_r <= 1'b0;
      maint_double_r <= 1'b0;
      ecc_r          <= '0;
    end else begin
      scrub_back_r   <= maint_scrub_r && prog_single;
      maint_single_r <= maint_read_r && prog_single;
      maint_double_r <= maint_read_r && prog_double;
      ecc_r          <= ecc_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    maint_data_r  <= words_from_prog(prog);
    scrub_index_r <= index_r;
    scrub_prog_r  <= prog;
  end

  assign o_maint_data   = maint_data_r;
  assign o_maint_single = maint_single_r;
  assign o_maint_double = maint_double_r;
  assign o_ecc          = ecc_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  // The syndrome field of an error event holds the Hamming bits only, and
  // action numbers past the program count wrap.
  logic unused_inputs;
  assign unused_inputs = ^{
    i_action, i_maint.table_id, i_maint.stage, i_maint.index, i_maint.done, i_maint.ecc_single,
    i_maint.ecc_double, prog_syndrome
  };

  a_one_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_read && i_maint_valid))
  else $error("mi_act: frame read and maintenance access in one cycle");

  a_scrub_slot_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      scrub_back_r |-> !i_read && !i_maint_valid)
  else $error("mi_act: scrub write-back met a slot on the program RAM");

  a_quiet_in_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_sweep_active |-> !i_read && !i_maint_valid)
  else $error("mi_act: access during the reset sweep");

  a_ecc_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(ecc_r.corrected && ecc_r.uncorrected))
  else $error("mi_act: corrected and uncorrected in one event");

endmodule
