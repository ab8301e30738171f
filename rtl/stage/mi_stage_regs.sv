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
  typedef logic [REG_WORDS-1:0][RB_ADDR_W-1:0] reg_addrs_t;

  function automatic reg_file_t field_masks();
    reg_file_t masks;
    for (int w = 0; w < REG_WORDS; w++) begin
      masks[w] = reg_field_mask(w);
    end
    return masks;
  endfunction

  function automatic reg_addrs_t reg_addrs();
    reg_addrs_t addrs;
    for (int w = 0; w < REG_WORDS; w++) begin
      addrs[w] = PAGE_BASE + RB_ADDR_W'(REG_STRIDE * w);
    end
    return addrs;
  endfunction

  function automatic logic [REG_WORDS-1:0] reg_present();
    logic [REG_WORDS-1:0] present;
    for (int w = 0; w < REG_WORDS; w++) begin
      present[w] = (reg_field_mask(w) != '0);
    end
    return present;
  endfunction

  localparam reg_file_t FIELD_MASK = field_masks();

  // ===========================================================================
  // Register bus
  // ===========================================================================
  reg_file_t                  regs_r;
  reg_file_t                  regs_nxt;
  logic      [REG_WORD_W-1:0] request_word;
  logic      [    CONT_W-1:0] read_data;
  logic      [REG_WORD_W-1:0] write_word;
  logic                       write;
  logic      [    CONT_W-1:0] write_data;

  mi_rb_slave #(
      .NUM_REGS(REG_WORDS),
      .ADDRS   (reg_addrs()),
      .PRESENT (reg_present())
  ) u_slave (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_rb_req     (i_rb_req),
      .o_rb_rsp     (o_rb_rsp),
      .o_index      (request_word),
      .o_word       (),
      .i_refuse     (1'b0),
      .i_rdata      (read_data),
      .o_write      (write),
      .o_write_index(write_word),
      .o_write_word (),
      .o_write_data (write_data)
  );

  // ===========================================================================
  // Registers
  // ===========================================================================
  // A write lands at the edge that ends its response cycle. Reads see
  // regs_nxt, so a read right behind a write returns the written value.
  always_comb begin
    regs_nxt = regs_r;
    if (write) begin
      regs_nxt[write_word] = write_data & FIELD_MASK[write_word];
    end
  end

  assign read_data = regs_nxt[request_word];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      regs_r <= '0;
    end else begin
      regs_r <= regs_nxt;
    end
  end

  // ===========================================================================
  // Fields
  // ===========================================================================
  always_comb begin
    o_cfg.enable               = regs_r[REG_STAGE_CTRL][STAGE_CTRL_ENABLE];
    o_cfg.sal_ctrl.index_src   = regs_r[REG_SAL_CTRL][SAL_CTRL_INDEX_LSB+:SRC_W];
    o_cfg.sal_ctrl.out_cont    = regs_r[REG_SAL_CTRL][SAL_CTRL_DST_LSB+:CONT_IDX_W];
    o_cfg.sal_ctrl.out_enable  = regs_r[REG_SAL_CTRL][SAL_CTRL_OUT_EN];
    o_cfg.sal_ctrl.pred_bit    = regs_r[REG_SAL_CTRL][SAL_CTRL_PRED_BIT_LSB+:SAL_PRED_W];
    o_cfg.sal_ctrl.pred_enable = regs_r[REG_SAL_CTRL][SAL_CTRL_PRED_EN];
    o_cfg.default_action       = regs_r[REG_DEFAULT_ACTION][ACT_NUM_W-1:0];
    for (int k = 0; k < KEY_WORDS; k++) begin
      o_cfg.em_sel[k]                      = regs_r[REG_EM_KEY_SEL][KEY_SEL_STRIDE*k+:SRC_W];
      o_cfg.tcm_sel[k]                     = regs_r[REG_TCM_KEY_SEL][KEY_SEL_STRIDE*k+:SRC_W];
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
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rb_rsp.ack |-> $past(
      i_rb_req.addr[RB_ADDR_W-1:OFFSET_W]
  ) == PAGE_BASE[RB_ADDR_W-1:OFFSET_W])
  else $error("mi_stage_regs: answer outside the stage page");

  a_write_in_fields :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (regs_r & ~FIELD_MASK) == '0)
  else $error("mi_stage_regs: register bit set outside its fields");

endmodule
