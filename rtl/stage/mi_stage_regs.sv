// =============================================================================
// mi_stage_regs.sv : match-action stage configuration registers
// =============================================================================

module mi_stage_regs
  import mi_pkg::*;
  import mi_stage_pkg::*;
#(
    parameter int STAGE = 0
) (
    input  logic       i_clk,
    input  logic       i_rst_n,
    input  rb_req_t    i_rb_req,
    output rb_rsp_t    o_rb_rsp,
    output stage_cfg_t o_cfg
);

  localparam logic [RB_ADDR_W-1:0] PAGE_BASE = RB_STAGE + RB_ADDR_W'(STAGE) * RB_STAGE_SZ;
  localparam int OFFSET_W = $clog2(int'(RB_STAGE_SZ));

  typedef logic [REG_WORDS-1:0][CONT_W-1:0] reg_file_t;

  function automatic reg_file_t field_masks();
    reg_file_t masks;
    for (int w = 0; w < REG_WORDS; w++) begin
      masks[w] = reg_field_mask(w);
    end
    return masks;
  endfunction

  localparam reg_file_t FIELD_MASK = field_masks();

  // ===========================================================================
  // Decode
  // ===========================================================================
  logic                  select;
  logic [REG_WORD_W-1:0] word;

  always_comb begin
    word = i_rb_req.addr[OFFSET_W-1:2];
    select = i_rb_req.valid &&
        (i_rb_req.addr[RB_ADDR_W-1:OFFSET_W] == PAGE_BASE[RB_ADDR_W-1:OFFSET_W]) &&
        (i_rb_req.addr[1:0] == 2'b00) && (FIELD_MASK[word] != '0);
  end

  // ===========================================================================
  // Registers
  // ===========================================================================
  // A write is held for one cycle and lands at the edge that ends its
  // response cycle. Reads see regs_nxt, so a read right behind a write
  // returns the written value.
  reg_file_t                  regs_r;
  reg_file_t                  regs_nxt;
  logic                       write_pending_r;
  logic      [REG_WORD_W-1:0] write_word_r;
  logic      [    CONT_W-1:0] write_data_r;
  rb_rsp_t                    rsp_r;
  rb_rsp_t                    rsp_nxt;

  always_comb begin
    regs_nxt = regs_r;
    if (write_pending_r) begin
      regs_nxt[write_word_r] = write_data_r;
    end
    regs_nxt = regs_nxt & FIELD_MASK;
  end

  always_comb begin
    rsp_nxt = '0;
    if (select) begin
      rsp_nxt.ack = 1'b1;
      if (!i_rb_req.write) begin
        rsp_nxt.rdata = regs_nxt[word];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      regs_r          <= '0;
      write_pending_r <= 1'b0;
      write_word_r    <= '0;
      write_data_r    <= '0;
      rsp_r           <= '0;
    end else begin
      regs_r          <= regs_nxt;
      write_pending_r <= select && i_rb_req.write;
      write_word_r    <= word;
      write_data_r    <= i_rb_req.wdata;
      rsp_r           <= rsp_nxt;
    end
  end

  assign o_rb_rsp = rsp_r;

  // ===========================================================================
  // Fields
  // ===========================================================================
  always_comb begin
    o_cfg.enable = regs_r[REG_STAGE_CTRL][0];
    o_cfg.sal_ctrl = sal_ctrl_t'({
      regs_r[REG_SAL_CTRL][27],
      regs_r[REG_SAL_CTRL][26:24],
      regs_r[REG_SAL_CTRL][22],
      regs_r[REG_SAL_CTRL][21:16],
      regs_r[REG_SAL_CTRL][6:0]
    });
    o_cfg.default_action = regs_r[REG_DEFAULT_ACTION][ACT_NUM_W-1:0];
    for (int k = 0; k < KEY_WORDS; k++) begin
      o_cfg.em_sel[k]                      = regs_r[REG_EM_KEY_SEL][8*k+:SRC_W];
      o_cfg.tcm_sel[k]                     = regs_r[REG_TCM_KEY_SEL][8*k+:SRC_W];
      o_cfg.em_mask[CONT_W*k+:CONT_W]      = regs_r[REG_EM_KEY_MASK+k];
      o_cfg.tcm_mask[CONT_W*k+:CONT_W]     = regs_r[REG_TCM_KEY_MASK+k];
      o_cfg.default_data[CONT_W*k+:CONT_W] = regs_r[REG_DEFAULT_DATA+k];
    end
    for (int i = 0; i < SAL_INSTRS; i++) begin
      o_cfg.sal_instr[i] = sal_instr_t'({
        regs_r[REG_SAL_INSTR+2*i+1][SAL_INSTR_W-CONT_W-1:0], regs_r[REG_SAL_INSTR+2*i]
      });
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
  a_answer_next_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rb_rsp.ack |-> $past(i_rb_req.valid))
  else $error("mi_stage_regs: answer without a request");

  a_silent_when_not_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_rb_rsp.ack |-> o_rb_rsp == '0)
  else $error("mi_stage_regs: data on the bus without an acknowledge");

  a_ack_own_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rsp_nxt.ack |-> i_rb_req.addr[RB_ADDR_W-1:OFFSET_W] == PAGE_BASE[RB_ADDR_W-1:OFFSET_W])
  else $error("mi_stage_regs: answer outside the stage page");

endmodule
