// =============================================================================
// mi_sal.sv : stateful ALU with register array and forwarding
// =============================================================================

module mi_sal
  import mi_pkg::*;
  import mi_secded_pkg::*;
#(
    parameter  int WORDS    = SAL_WORDS,
    parameter  int HALF_W   = CONT_W,
    parameter  int RD_TO_EX = 6,
    localparam int IDX_W    = $clog2(WORDS),
    localparam int WORD_W   = 2 * HALF_W
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    // Read, cycle R
    input  logic                          i_rd_valid,
    input  logic       [       IDX_W-1:0] i_rd_index,
    // Operation of that read, cycle R + RD_TO_EX - 1
    input  logic                          i_op_valid,
    input  logic                          i_op_write,
    input  logic                          i_op_scrub,
    input  sal_instr_t                    i_instr,
    input  logic       [      HALF_W-1:0] i_cmp_value,
    input  logic       [      HALF_W-1:0] i_lo_value,
    input  logic       [      HALF_W-1:0] i_hi_value,
    // Result, cycle R + RD_TO_EX
    output logic                          o_valid,
    output logic       [      WORD_W-1:0] o_old,
    output logic       [      HALF_W-1:0] o_out,
    output logic                          o_pred,
    output logic                          o_ecc_single,
    output logic                          o_ecc_double,
    // Reset sweep and errors
    input  logic                          i_sweep_active,
    input  logic       [SWEEP_ADDR_W-1:0] i_sweep_addr,
    output ecc_event_t                    o_ecc
);

  localparam int CODE_W = secded_code_width(WORD_W);
  localparam int CHECK_W = secded_check_width(WORD_W);
  localparam bit STAGED = (RD_TO_EX > 2);
  localparam int CARRY = RD_TO_EX - 2 - int'(STAGED);
  localparam int HIST = RD_TO_EX;
  localparam int ECC_ADDR_W = $bits(o_ecc.addr);
  localparam int ECC_SYNDROME_W = $bits(o_ecc.syndrome);

  if (RD_TO_EX < 2) begin : g_depth_check
    $error("mi_sal: RD_TO_EX must be at least 2");
  end

  typedef struct packed {
    logic [WORD_W-1:0]  data;
    logic               corrected;
    logic               uncorrected;
    logic [CHECK_W-1:0] syndrome;
  } fetch_t;

  typedef struct packed {
    logic [IDX_W-1:0]  index;
    logic [WORD_W-1:0] value;
  } write_t;

  typedef struct packed {
    logic [IDX_W-1:0]  index;
    sal_cmp_e          cmp;
    sal_upd_e          lo_true;
    sal_upd_e          lo_false;
    sal_upd_e          hi_true;
    sal_upd_e          hi_false;
    sal_out_e          out_sel;
    logic [HALF_W-1:0] cmp_value;
    logic [HALF_W-1:0] lo_value;
    logic [HALF_W-1:0] hi_value;
    logic              forward;
    logic [WORD_W-1:0] value;
    logic              corrected;
    logic              uncorrected;
  } exec_t;

  // ===========================================================================
  // Update semantics
  // ===========================================================================
  function automatic logic compare(input sal_cmp_e cmp, input logic [HALF_W-1:0] value,
                                   input logic [HALF_W-1:0] operand);
    logic equal;
    logic lower;
    equal = (value == operand);
    lower = (value < operand);
    case (cmp)
      CMP_TRUE: return 1'b1;
      CMP_EQ:   return equal;
      CMP_NE:   return !equal;
      CMP_LT:   return lower;
      CMP_GE:   return !lower;
      CMP_GT:   return !lower && !equal;
      CMP_LE:   return lower || equal;
      default:  return 1'b0;
    endcase
  endfunction

  // Both updates of a half share one adder, one subtractor and one compare
  function automatic logic [HALF_W-1:0] update(
      input sal_upd_e code, input logic [HALF_W-1:0] value, input logic [HALF_W-1:0] operand,
      input logic [HALF_W-1:0] sum, input logic [HALF_W-1:0] difference, input logic lower);
    case (code)
      UPD_SET:  return operand;
      UPD_ADD:  return sum;
      UPD_SUB:  return difference;
      UPD_MIN:  return lower ? value : operand;
      UPD_MAX:  return lower ? operand : value;
      UPD_ZERO: return '0;
      default:  return value;
    endcase
  endfunction

  // ===========================================================================
  // Array
  // ===========================================================================
  // With STAGED the RAM registers its ports per group of tiles, so the read
  // lands one cycle later and one fewer carry register follows it, and the
  // write port is driven one cycle ahead.
  logic              ram_wr_en;
  logic [ IDX_W-1:0] ram_wr_addr;
  logic [CODE_W-1:0] ram_wr_code;
  logic [CODE_W-1:0] ram_rd_code;

  mi_ram_2p #(
      .WORDS      (WORDS),
      .WIDTH      (CODE_W),
      .INPUT_STAGE(STAGED)
  ) u_ram (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_rd_en  (i_rd_valid),
      .i_rd_addr(i_rd_index),
      .o_rd_data(ram_rd_code),
      .i_wr_en  (ram_wr_en),
      .i_wr_addr(ram_wr_addr),
      .i_wr_data(ram_wr_code)
  );

  // ===========================================================================
  // Read pipeline
  // ===========================================================================
  logic   [RD_TO_EX-1:1]            rd_valid_r;
  logic   [RD_TO_EX-1:1][IDX_W-1:0] rd_index_r;
  fetch_t                           fetch_dec;
  fetch_t                           fetch_sel;
  logic                             sel_valid;
  logic   [   IDX_W-1:0]            sel_index;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_valid_r <= '0;
    end else begin
      rd_valid_r[1] <= i_rd_valid;
      for (int k = 2; k < RD_TO_EX; k++) begin
        rd_valid_r[k] <= rd_valid_r[k-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    rd_index_r[1] <= i_rd_index;
    for (int k = 2; k < RD_TO_EX; k++) begin
      rd_index_r[k] <= rd_index_r[k-1];
    end
  end

  assign sel_valid = rd_valid_r[RD_TO_EX-1];
  assign sel_index = rd_index_r[RD_TO_EX-1];

  mi_secded_dec #(
      .DATA_W(WORD_W)
  ) u_dec (
      .i_code    (ram_rd_code),
      .o_data    (fetch_dec.data),
      .o_single  (fetch_dec.corrected),
      .o_double  (fetch_dec.uncorrected),
      .o_syndrome(fetch_dec.syndrome)
  );

  if (CARRY == 0) begin : g_fetch_direct
    assign fetch_sel = fetch_dec;
  end else begin : g_fetch_carry
    fetch_t [CARRY:1] fetch_r;

    always_ff @(posedge i_clk) begin
      fetch_r[1] <= fetch_dec;
      for (int k = 2; k <= CARRY; k++) begin
        fetch_r[k] <= fetch_r[k-1];
      end
    end

    assign fetch_sel = fetch_r[CARRY];
  end

  // ===========================================================================
  // Writes in flight
  // ===========================================================================
  // wr_r is the write on the RAM port in this cycle. Every write issued since
  // the read of the selecting access was missed by that read and is found in
  // the history instead.
  logic   wr_valid_r;
  write_t wr_r;
  logic   wr_valid_nxt;
  write_t wr_nxt;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_valid_r <= 1'b0;
    end else begin
      wr_valid_r <= wr_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    wr_r <= wr_nxt;
  end

  // ===========================================================================
  // Select, cycle R + RD_TO_EX - 1
  // ===========================================================================
  // Newest match wins. The access one ahead has not produced its value yet,
  // so a match with it is only flagged here and resolved in the execute cycle.
  logic                    exec_valid_r;
  logic                    exec_write_r;
  exec_t                   exec_r;
  exec_t                   exec_nxt;
  logic       [WORD_W-1:0] sel_value;
  logic                    sel_hit;
  logic                    sel_forward;
  ecc_event_t              ecc_nxt;
  ecc_event_t              ecc_r;

  mi_write_history #(
      .KEY_W (IDX_W),
      .DATA_W(WORD_W),
      .DEPTH (HIST)
  ) u_history (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_wr_valid(wr_valid_r),
      .i_wr_key  (wr_r.index),
      .i_wr_data (wr_r.value),
      .i_rd_key  (sel_index),
      .i_rd_data (fetch_sel.data),
      .o_rd_data (sel_value),
      .o_rd_hit  (sel_hit)
  );

  assign sel_forward = exec_valid_r && exec_write_r && (exec_r.index == sel_index);

  always_comb begin
    exec_nxt             = '0;
    exec_nxt.index       = sel_index;
    exec_nxt.cmp         = i_instr.cmp;
    exec_nxt.lo_true     = i_instr.lo_true;
    exec_nxt.lo_false    = i_instr.lo_false;
    exec_nxt.hi_true     = i_instr.hi_true;
    exec_nxt.hi_false    = i_instr.hi_false;
    exec_nxt.out_sel     = i_instr.out_sel;
    exec_nxt.cmp_value   = i_cmp_value;
    exec_nxt.lo_value    = i_lo_value;
    exec_nxt.hi_value    = i_hi_value;
    exec_nxt.forward     = sel_forward;
    exec_nxt.value       = sel_value;
    exec_nxt.corrected   = !sel_hit && !sel_forward && fetch_sel.corrected;
    exec_nxt.uncorrected = !sel_hit && !sel_forward && fetch_sel.uncorrected;
  end

  always_comb begin
    ecc_nxt             = '0;
    ecc_nxt.corrected   = i_op_valid && exec_nxt.corrected;
    ecc_nxt.uncorrected = i_op_valid && exec_nxt.uncorrected;
    ecc_nxt.addr        = ECC_ADDR_W'(sel_index);
    ecc_nxt.syndrome    = ECC_SYNDROME_W'(fetch_sel.syndrome);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      exec_valid_r <= 1'b0;
      exec_write_r <= 1'b0;
      ecc_r        <= '0;
    end else begin
      exec_valid_r <= i_op_valid;
      // A scrub leaves an uncorrectable word in place, so no later access
      // takes it as a newer write
      exec_write_r <= i_op_valid && i_op_write && !(i_op_scrub && exec_nxt.uncorrected);
      ecc_r        <= ecc_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    exec_r <= exec_nxt;
  end

  // ===========================================================================
  // Execute, cycle R + RD_TO_EX
  // ===========================================================================
  // Loop of adjacent accesses: wr_r, forward mux, one add or compare, select,
  // wr_r. The compare and both candidate updates run side by side.
  logic [WORD_W-1:0] old_value;
  logic [HALF_W-1:0] old_lo;
  logic [HALF_W-1:0] old_hi;
  logic [HALF_W-1:0] lo_sum;
  logic [HALF_W-1:0] lo_difference;
  logic              lo_lower;
  logic [HALF_W-1:0] hi_sum;
  logic [HALF_W-1:0] hi_difference;
  logic              hi_lower;
  logic              predicate;
  logic [HALF_W-1:0] new_lo;
  logic [HALF_W-1:0] new_hi;
  logic [HALF_W-1:0] out_value;

  always_comb begin
    old_value = exec_r.forward ? wr_r.value : exec_r.value;
    old_lo = old_value[HALF_W-1:0];
    old_hi = old_value[WORD_W-1:HALF_W];

    lo_sum = old_lo + exec_r.lo_value;
    lo_difference = old_lo - exec_r.lo_value;
    lo_lower = old_lo < exec_r.lo_value;
    hi_sum = old_hi + exec_r.hi_value;
    hi_difference = old_hi - exec_r.hi_value;
    hi_lower = old_hi < exec_r.hi_value;

    predicate = compare(exec_r.cmp, old_lo, exec_r.cmp_value);

    new_lo = predicate ?
        update(exec_r.lo_true, old_lo, exec_r.lo_value, lo_sum, lo_difference, lo_lower) :
        update(exec_r.lo_false, old_lo, exec_r.lo_value, lo_sum, lo_difference, lo_lower);
    new_hi = predicate ?
        update(exec_r.hi_true, old_hi, exec_r.hi_value, hi_sum, hi_difference, hi_lower) :
        update(exec_r.hi_false, old_hi, exec_r.hi_value, hi_sum, hi_difference, hi_lower);

    case (exec_r.out_sel)
      OUT_OLD_LO: out_value = old_lo;
      OUT_NEW_LO: out_value = new_lo;
      OUT_OLD_HI: out_value = old_hi;
      default:    out_value = new_hi;
    endcase
  end

  assign wr_valid_nxt = exec_valid_r && exec_write_r;
  assign wr_nxt       = '{index: exec_r.index, value: {new_hi, new_lo}};

  assign o_valid      = exec_valid_r;
  assign o_old        = old_value;
  assign o_out        = out_value;
  assign o_pred       = predicate;
  assign o_ecc_single = exec_r.corrected;
  assign o_ecc_double = exec_r.uncorrected;
  assign o_ecc        = ecc_r;

  // ===========================================================================
  // Write port
  // ===========================================================================
  logic                port_wr_valid;
  write_t              port_wr;
  logic   [CODE_W-1:0] wr_code;

  if (STAGED) begin : g_port_ahead
    assign port_wr_valid = wr_valid_nxt;
    assign port_wr       = wr_nxt;
  end else begin : g_port_now
    assign port_wr_valid = wr_valid_r;
    assign port_wr       = wr_r;
  end

  mi_secded_enc #(
      .DATA_W(WORD_W)
  ) u_enc (
      .i_data(port_wr.value),
      .o_code(wr_code)
  );

  mi_sweep_write #(
      .WORDS(WORDS),
      .WIDTH(CODE_W)
  ) u_sweep (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_wr_valid    (port_wr_valid),
      .i_wr_addr     (port_wr.index),
      .i_wr_data     (wr_code),
      .i_sweep_active(i_sweep_active),
      .i_sweep_addr  (i_sweep_addr),
      .o_wr_en       (ram_wr_en),
      .o_wr_addr     (ram_wr_addr),
      .o_wr_data     (ram_wr_code)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================
  logic unused_operand_fields;
  assign unused_operand_fields = ^{i_instr.cmp_opnd, i_instr.lo_opnd, i_instr.hi_opnd};

  a_op_has_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_op_valid || sel_valid)
  else $error("mi_sal: operation without its read");

  a_quiet_in_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_sweep_active || (!i_rd_valid && !i_op_valid))
  else $error("mi_sal: access during the reset sweep");

  a_forward_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(exec_valid_r && exec_r.forward) || (wr_valid_r && (wr_r.index == exec_r.index)))
  else $error("mi_sal: forward from a write that is not there");

  a_ecc_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(ecc_r.corrected && ecc_r.uncorrected))
  else $error("mi_sal: corrected and uncorrected in one event");

endmodule
