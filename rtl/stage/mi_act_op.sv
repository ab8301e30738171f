// =============================================================================
// mi_act_op.sv : one container operation of an action program
// =============================================================================

module mi_act_op
  import mi_pkg::*;
  import mi_stage_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    // Operation and operands, cycle 6
    input  logic                        i_prog_ok,
    input  act_op_t                     i_op,
    input  logic                        i_hit,
    input  logic       [ PRED_BITS-1:0] i_pred_bits,
    input  src_space_t                  i_src,
    input  logic       [ACT_DATA_W-1:0] i_data,
    // Result, cycle 7
    output logic                        o_write,
    output logic                        o_ctrl,
    output logic       [CONT_IDX_W-1:0] o_dst,
    output logic       [    CONT_W-1:0] o_result,
    output logic       [    CTRL_W-1:0] o_ctrl_mask,
    output logic       [    CTRL_W-1:0] o_ctrl_value
);

  localparam int SHIFT_W = $clog2(CONT_W);
  localparam logic [OP_PRED_W-1:0] PRED_ALWAYS = OP_PRED_W'(0);
  localparam logic [OP_PRED_W-1:0] PRED_HIT = OP_PRED_W'(1);
  localparam logic [OP_PRED_W-1:0] PRED_MISS = OP_PRED_W'(2);
  localparam int PRED_BIT_FLAG = PRED_SEL_W;
  localparam logic [OP_CODE_W-1:0] OP_CTRL = OP_CODE_W'(9);

  function automatic logic op_enabled(input logic [OP_PRED_W-1:0] pred, input logic hit,
                                      input logic [PRED_BITS-1:0] flags);
    if (pred == PRED_ALWAYS) return 1'b1;
    if (pred == PRED_HIT) return hit;
    if (pred == PRED_MISS) return !hit;
    if (pred[PRED_BIT_FLAG]) return flags[pred[PRED_SEL_W-1:0]];
    return 1'b0;
  endfunction

  function automatic logic writes_container(input op_code_e code);
    return (code >= OP_SET) && (code <= OP_MAX);
  endfunction

  // ===========================================================================
  // Predicate and operand select, cycle 6
  // ===========================================================================
  logic                      enabled;
  logic                      write_nxt;
  logic                      ctrl_nxt;
  logic                      write_r;
  logic                      ctrl_r;
  op_code_e                  code_r;
  logic     [CONT_IDX_W-1:0] dst_r;
  logic     [    CONT_W-1:0] a_r;
  logic     [    CONT_W-1:0] b_r;

  assign enabled   = i_prog_ok && op_enabled(i_op.pred, i_hit, i_pred_bits);
  assign write_nxt = enabled && writes_container(i_op.code) && (32'(i_op.dst) < NUM_CONT);
  assign ctrl_nxt  = enabled && (i_op.code == OP_CTRL);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_r <= 1'b0;
      ctrl_r  <= 1'b0;
    end else begin
      write_r <= write_nxt;
      ctrl_r  <= ctrl_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    code_r <= i_op.code;
    dst_r  <= i_op.dst;
    a_r    <= operand_value(i_src, i_data, i_op.a);
    b_r    <= operand_value(i_src, i_data, i_op.b);
  end

  // ===========================================================================
  // Operation, cycle 7
  // ===========================================================================
  always_comb begin
    case (code_r)
      OP_SET:  o_result = b_r;
      OP_COPY: o_result = a_r;
      OP_ADD:  o_result = a_r + b_r;
      OP_SUB:  o_result = a_r - b_r;
      OP_SHL:  o_result = a_r << b_r[SHIFT_W-1:0];
      OP_SHR:  o_result = a_r >> b_r[SHIFT_W-1:0];
      OP_MIN:  o_result = (a_r < b_r) ? a_r : b_r;
      OP_MAX:  o_result = (a_r > b_r) ? a_r : b_r;
      default: o_result = '0;
    endcase
  end

  assign o_write      = write_r;
  assign o_ctrl       = ctrl_r;
  assign o_dst        = dst_r;
  assign o_ctrl_mask  = a_r[CTRL_W-1:0];
  assign o_ctrl_value = b_r[CTRL_W-1:0];

  // ===========================================================================
  // Assertions
  // ===========================================================================
  a_write_or_ctrl :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(write_r && ctrl_r))
  else $error("mi_act_op: container write and control write from one operation");

endmodule
