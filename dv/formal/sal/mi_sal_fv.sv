// =============================================================================
// mi_sal_fv.sv : forwarding proof harness of the stateful ALU
// =============================================================================

module mi_sal_fv
  import mi_pkg::*;
#(
    parameter  int WORDS    = 4,
    parameter  int HALF_W   = 4,
    parameter  int RD_TO_EX = 3,
    localparam int IDX_W    = $clog2(WORDS),
    localparam int WORD_W   = 2 * HALF_W
) (
    input logic                    i_clk,
    input logic                    i_rst_n,
    input logic                    i_rd_valid,
    input logic       [ IDX_W-1:0] i_rd_index,
    input logic                    i_op_valid,
    input logic                    i_op_write,
    input sal_instr_t              i_instr,
    input logic       [HALF_W-1:0] i_cmp_value,
    input logic       [HALF_W-1:0] i_lo_value,
    input logic       [HALF_W-1:0] i_hi_value,
    input logic       [ IDX_W-1:0] i_track
);

  // The tools start from any register value, so the first cycle is a reset.
  // Every reset is followed by the sweep, as in the block, after which the
  // reference register of the tracked index is zero. The tracked index is
  // any constant, so the properties hold for every index.
  localparam int SWEEP_W = $clog2(WORDS + 1);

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
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_rd_valid    (i_rd_valid),
      .i_rd_index    (i_rd_index),
      .i_op_valid    (i_op_valid),
      .i_op_write    (i_op_write),
      .i_op_scrub    (1'b0),
      .i_instr       (i_instr),
      .i_cmp_value   (i_cmp_value),
      .i_lo_value    (i_lo_value),
      .i_hi_value    (i_hi_value),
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
  // Reset and sweep
  // ===========================================================================
  logic               reset_seen_r = 1'b0;
  logic [SWEEP_W-1:0] sweep_count_r;
  logic               ready_r;
  logic [  IDX_W-1:0] track_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reset_seen_r  <= 1'b1;
      sweep_count_r <= '0;
      ready_r       <= 1'b0;
    end else if (!ready_r) begin
      sweep_count_r <= sweep_count_r + 1'b1;
      ready_r       <= (32'(sweep_count_r) == WORDS - 1);
    end
    track_r <= i_track;
  end

  assign sweep_active = i_rst_n && !ready_r;
  assign sweep_addr   = 14'(sweep_count_r);

  // ===========================================================================
  // Serial reference of the tracked register
  // ===========================================================================
  function automatic logic ref_compare(input sal_cmp_e cmp, input logic [HALF_W-1:0] lo,
                                       input logic [HALF_W-1:0] operand);
    case (cmp)
      CMP_TRUE: return 1'b1;
      CMP_EQ:   return lo == operand;
      CMP_NE:   return lo != operand;
      CMP_LT:   return lo < operand;
      CMP_GE:   return lo >= operand;
      CMP_GT:   return lo > operand;
      CMP_LE:   return lo <= operand;
      default:  return 1'b0;
    endcase
  endfunction

  function automatic logic [HALF_W-1:0] ref_update(
      input sal_upd_e code, input logic [HALF_W-1:0] old, input logic [HALF_W-1:0] operand);
    case (code)
      UPD_SET:  return operand;
      UPD_ADD:  return old + operand;
      UPD_SUB:  return old - operand;
      UPD_MIN:  return (old < operand) ? old : operand;
      UPD_MAX:  return (old > operand) ? old : operand;
      UPD_ZERO: return '0;
      default:  return old;
    endcase
  endfunction

  logic [RD_TO_EX-1:1]            issued_r;
  logic [RD_TO_EX-1:1][IDX_W-1:0] issued_index_r;
  logic [  WORD_W-1:0]            ref_r;
  logic                           tracked;
  logic [  HALF_W-1:0]            ref_lo;
  logic [  HALF_W-1:0]            ref_hi;
  logic                           ref_pred;
  logic [  HALF_W-1:0]            ref_new_lo;
  logic [  HALF_W-1:0]            ref_new_hi;
  logic [  HALF_W-1:0]            ref_out;
  logic                           expect_r;
  logic                           op_r;
  logic [  WORD_W-1:0]            expect_old_r;
  logic [  HALF_W-1:0]            expect_out_r;
  logic                           expect_pred_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issued_r <= '0;
    end else begin
      issued_r[1] <= i_rd_valid;
      for (int k = 2; k < RD_TO_EX; k++) begin
        issued_r[k] <= issued_r[k-1];
      end
    end
    issued_index_r[1] <= i_rd_index;
    for (int k = 2; k < RD_TO_EX; k++) begin
      issued_index_r[k] <= issued_index_r[k-1];
    end
  end

  always_comb begin
    tracked    = ready_r && i_op_valid && (issued_index_r[RD_TO_EX-1] == track_r);
    ref_lo     = ref_r[HALF_W-1:0];
    ref_hi     = ref_r[WORD_W-1:HALF_W];
    ref_pred   = ref_compare(i_instr.cmp, ref_lo, i_cmp_value);
    ref_new_lo = ref_update(ref_pred ? i_instr.lo_true : i_instr.lo_false, ref_lo, i_lo_value);
    ref_new_hi = ref_update(ref_pred ? i_instr.hi_true : i_instr.hi_false, ref_hi, i_hi_value);
    case (i_instr.out_sel)
      OUT_OLD_LO: ref_out = ref_lo;
      OUT_NEW_LO: ref_out = ref_new_lo;
      OUT_OLD_HI: ref_out = ref_hi;
      default:    ref_out = ref_new_hi;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      expect_r <= 1'b0;
      op_r     <= 1'b0;
    end else begin
      expect_r <= tracked;
      op_r     <= i_op_valid;
    end
    if (!ready_r) begin
      ref_r <= '0;
    end else if (tracked && i_op_write) begin
      ref_r <= {ref_new_hi, ref_new_lo};
    end
    expect_old_r  <= ref_r;
    expect_out_r  <= ref_out;
    expect_pred_r <= ref_pred;
  end

  // ===========================================================================
  // Induction invariants
  // ===========================================================================
  // These look inside the unit so the proof closes: every RAM word is a
  // code word, and the newest copy of the tracked register, whether on the
  // write port or in the array, equals the reference once the operation in
  // the execute cycle is accounted for.
  localparam int CODE_W = mi_secded_pkg::secded_code_width(WORD_W);

  // As in the unit, a read more than two cycles ahead of execution registers
  // the RAM ports. The array is then seen with its staged write applied,
  // which holds wr_r or, after the sweep, the last sweep word.
  localparam bit STAGED = (RD_TO_EX > 2);

  logic [ WORDS-1:0]             code_valid;
  logic [ WORDS-1:0][CODE_W-1:0] code_expected;
  logic [ WORDS-1:0][CODE_W-1:0] array_view;
  logic                          exec_writes_track;
  logic                          port_writes_track;
  logic [CODE_W-1:0]             track_code;
  logic [CODE_W-1:0]             port_code;

  always_comb begin
    for (int w = 0; w < WORDS; w++) begin
      array_view[w] = u_dut.u_ram.g_flop.mem[w];
    end
    if (STAGED && u_dut.u_ram.g_flop.wr_en) begin
      array_view[u_dut.u_ram.g_flop.wr_addr] = u_dut.u_ram.g_flop.wr_data;
    end
  end

  for (genvar w = 0; w < WORDS; w++) begin : g_code
    mi_secded_enc #(
        .DATA_W(WORD_W)
    ) u_enc (
        .i_data(array_view[w][WORD_W-1:0]),
        .o_code(code_expected[w])
    );
    assign code_valid[w] = (code_expected[w] == array_view[w]);
  end

  mi_secded_enc #(
      .DATA_W(WORD_W)
  ) u_port_enc (
      .i_data(u_dut.wr_r.value),
      .o_code(port_code)
  );

  assign exec_writes_track = u_dut.exec_valid_r && u_dut.exec_write_r &&
      (u_dut.exec_r.index == track_r);
  assign port_writes_track = u_dut.wr_valid_r && (u_dut.wr_r.index == track_r);
  assign track_code = array_view[track_r];

  // The staged ports follow the unit's own registers
  p_stage_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(STAGED && ready_r) || (u_dut.u_ram.g_flop.rd_en == u_dut.rd_valid_r[1] &&
      (!u_dut.rd_valid_r[1] || u_dut.u_ram.g_flop.rd_addr == u_dut.rd_index_r[1])))
  else $error("mi_sal_fv: staged read differs from the read pipeline");

  p_stage_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(STAGED && ready_r && u_dut.wr_valid_r) || (u_dut.u_ram.g_flop.wr_en &&
      u_dut.u_ram.g_flop.wr_addr == u_dut.wr_r.index && u_dut.u_ram.g_flop.wr_data == port_code))
  else $error("mi_sal_fv: staged write differs from wr_r");

  p_array_coded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !ready_r || (&code_valid))
  else $error("mi_sal_fv: array word that is not a code word");

  p_port_newest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(ready_r && !exec_writes_track && port_writes_track) || u_dut.wr_r.value == ref_r)
  else $error("mi_sal_fv: write port holds a stale value of index %0d", track_r);

  p_array_newest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(ready_r && !exec_writes_track && !port_writes_track) || track_code[WORD_W-1:0] == ref_r)
  else $error("mi_sal_fv: array holds a stale value of index %0d", track_r);

  // ===========================================================================
  // Environment
  // ===========================================================================
  // An operation belongs to a read RD_TO_EX - 1 cycles earlier, nothing
  // runs during the sweep, and the tracked index never changes.
  e_reset_first :
  assume property (@(posedge i_clk) reset_seen_r || !i_rst_n);

  e_track_constant :
  assume property (@(posedge i_clk) !reset_seen_r || i_track == track_r);

  e_quiet_in_sweep :
  assume property (@(posedge i_clk) !sweep_active || (!i_rd_valid && !i_op_valid));

  e_operation_after_read :
  assume property (@(posedge i_clk) !i_op_valid || issued_r[RD_TO_EX-1]);

  // ===========================================================================
  // Properties
  // ===========================================================================
  p_old_serial :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !expect_r || out_old == expect_old_r)
  else $error("mi_sal_fv: index %0d saw %h, serial order gives %h", track_r, out_old, expect_old_r);

  p_result_serial :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !expect_r || (out_value == expect_out_r && out_pred == expect_pred_r))
  else $error("mi_sal_fv: index %0d output or predicate differs from serial order", track_r);

  p_one_result_per_operation :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_valid == op_r)
  else $error("mi_sal_fv: result without operation or operation without result");

  p_no_false_error :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !out_valid || (!out_single && !out_double && !ecc.corrected && !ecc.uncorrected))
  else $error("mi_sal_fv: error reported on a clean array");

endmodule
