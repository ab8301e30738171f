// =============================================================================
// mi_stage.sv : one match-action stage
// =============================================================================

module mi_stage
  import mi_pkg::*;
  import mi_stage_pkg::*;
#(
    parameter int STAGE = 0
) (
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  hp_slot_t                        i_slot,
    output hp_slot_t                        o_slot,
    input  rb_req_t                         i_rb_req,
    output rb_rsp_t                         o_rb_rsp,
    input  logic                            i_sweep_active,
    input  logic       [  SWEEP_ADDR_W-1:0] i_sweep_addr,
    output ecc_event_t [RAMS_PER_STAGE-1:0] o_ecc,
    output logic                            o_em_hit,
    output logic                            o_em_miss,
    output logic                            o_tcm_hit,
    output logic                            o_tcm_miss
);

  typedef struct packed {
    logic active;
    logic em;
    logic tcm;
    logic act;
    logic sal;
  } route_t;

  // ===========================================================================
  // Registers
  // ===========================================================================
  stage_cfg_t cfg;

  mi_stage_regs #(
      .STAGE(STAGE)
  ) u_regs (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_rb_req(i_rb_req),
      .o_rb_rsp(o_rb_rsp),
      .o_cfg   (cfg)
  );

  // ===========================================================================
  // Slot pipeline
  // ===========================================================================
  // Only the slot kind and the routing flags are reset. The rest of the slot
  // is data that nothing acts on while its kind is empty.
  slot_kind_e [CYC_OUT:1] kind_r;
  hp_slot_t   [CYC_OUT:1] slot_r;
  route_t     [CYC_OUT:1] route_r;
  route_t                 route_in;
  hp_slot_t               slot_result;
  hp_slot_t               slot_out;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      kind_r  <= {CYC_OUT{SLOT_EMPTY}};
      route_r <= '0;
    end else begin
      kind_r[1]  <= i_slot.kind;
      route_r[1] <= route_in;
      for (int k = 2; k <= CYC_OUT; k++) begin
        kind_r[k]  <= kind_r[k-1];
        route_r[k] <= route_r[k-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    slot_r[1] <= i_slot;
    for (int k = 2; k <= CYC_OUT; k++) begin
      if (k == CYC_RESULT + 1) begin
        slot_r[k] <= slot_result;
      end else if (k == CYC_OUT) begin
        slot_r[k] <= slot_out;
      end else begin
        slot_r[k] <= slot_r[k-1];
      end
    end
  end

  always_comb begin
    o_slot      = slot_r[CYC_OUT];
    o_slot.kind = kind_r[CYC_OUT];
  end

  // ===========================================================================
  // Cycle 0: routing, keys and register index
  // ===========================================================================
  logic                       skip_in;
  logic                       own_in;
  src_space_t                 src_in;
  logic       [    KEY_W-1:0] em_key_nxt;
  logic       [    KEY_W-1:0] tcm_key_nxt;
  logic       [SAL_IDX_W-1:0] sal_index_nxt;
  logic       [    KEY_W-1:0] tcm_key_r;
  logic       [SAL_IDX_W-1:0] sal_index_r;

  always_comb begin
    skip_in = (i_slot.meta.rx != '0) || i_slot.meta.prs.truncated || i_slot.meta.prs.parse_err;
    own_in = (i_slot.kind == SLOT_MAINT) && (32'(i_slot.body.maint.req.stage) == STAGE);

    route_in.active = (i_slot.kind == SLOT_FRAME) && cfg.enable && !skip_in;
    route_in.em = own_in && (i_slot.body.maint.req.table_id == TBL_EM);
    route_in.tcm = own_in && (i_slot.body.maint.req.table_id inside {TBL_TCM, TBL_TCM_RES});
    route_in.act = own_in && (i_slot.body.maint.req.table_id == TBL_ACT);
    route_in.sal = own_in && (i_slot.body.maint.req.table_id == TBL_SAL);
  end

  always_comb begin
    src_in = source_space(i_slot.body.hv[NUM_CONT-1:0], i_slot.meta, i_slot.ctrl);
    for (int k = 0; k < KEY_WORDS; k++) begin
      em_key_nxt[KEY_W-CONT_W*(k+1)+:CONT_W]  = src_in[cfg.em_sel[k]];
      tcm_key_nxt[KEY_W-CONT_W*(k+1)+:CONT_W] = src_in[cfg.tcm_sel[k]];
    end
    em_key_nxt  = em_key_nxt & cfg.em_mask;
    tcm_key_nxt = tcm_key_nxt & cfg.tcm_mask;

    if (route_in.sal) begin
      sal_index_nxt = i_slot.body.maint.req.index[SAL_IDX_W-1:0];
    end else begin
      sal_index_nxt = src_in[cfg.sal_ctrl.index_src][SAL_IDX_W-1:0];
    end
  end

  always_ff @(posedge i_clk) begin
    tcm_key_r   <= tcm_key_nxt;
    sal_index_r <= sal_index_nxt;
  end

  // ===========================================================================
  // Cycles 0 to 5: match units
  // ===========================================================================
  // The exact match takes its slot in cycle 0 and registers it per RAM way,
  // so its row hash shares the key cycle.
  logic                        em_hit;
  logic       [ ACT_NUM_W-1:0] em_action;
  logic       [ACT_DATA_W-1:0] em_data;
  maint_t                      em_maint;
  ecc_event_t [  EM_BANKS-1:0] em_ecc;
  logic                        tcm_hit;
  logic       [ ACT_NUM_W-1:0] tcm_action;
  logic       [ACT_DATA_W-1:0] tcm_data;
  maint_t                      tcm_maint;
  ecc_event_t                  tcm_ecc;

  mi_em #(
      .STAGE(STAGE)
  ) u_em (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_lookup      (route_in.active),
      .i_key         (em_key_nxt),
      .i_maint_valid (route_in.em),
      .i_maint       (i_slot.body.maint.req),
      .o_hit         (em_hit),
      .o_action      (em_action),
      .o_data        (em_data),
      .o_maint       (em_maint),
      .i_sweep_active(i_sweep_active),
      .i_sweep_addr  (i_sweep_addr),
      .o_ecc         (em_ecc)
  );

  mi_tcm #(
      .STAGE(STAGE)
  ) u_tcm (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_lookup      (route_r[CYC_LOOKUP].active),
      .i_key         (tcm_key_r),
      .i_maint_valid (route_r[CYC_LOOKUP].tcm),
      .i_maint       (slot_r[CYC_LOOKUP].body.maint.req),
      .o_hit         (tcm_hit),
      .o_action      (tcm_action),
      .o_data        (tcm_data),
      .o_maint       (tcm_maint),
      .i_sweep_active(i_sweep_active),
      .i_sweep_addr  (i_sweep_addr),
      .o_ecc         (tcm_ecc)
  );

  // ===========================================================================
  // Cycle 5: action selection and program read
  // ===========================================================================
  logic                  lookup;
  logic [ ACT_NUM_W-1:0] action;
  logic [ACT_DATA_W-1:0] action_data;
  logic [ACT_DATA_W-1:0] action_data_r;
  logic                  hit_r;
  logic                  em_hit_r;
  logic                  em_miss_r;
  logic                  tcm_hit_r;
  logic                  tcm_miss_r;

  assign lookup = route_r[CYC_RESULT].active;

  always_comb begin
    if (em_hit) begin
      action      = em_action;
      action_data = em_data;
    end else if (tcm_hit) begin
      action      = tcm_action;
      action_data = tcm_data;
    end else begin
      action      = cfg.default_action;
      action_data = cfg.default_data;
    end
  end

  always_comb begin
    slot_result = slot_r[CYC_RESULT];
    if (route_r[CYC_RESULT].em) begin
      slot_result.body.maint.req = em_maint;
    end
    if (route_r[CYC_RESULT].tcm) begin
      slot_result.body.maint.req = tcm_maint;
    end
  end

  always_ff @(posedge i_clk) begin
    action_data_r <= action_data;
    hit_r         <= em_hit || tcm_hit;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      em_hit_r   <= 1'b0;
      em_miss_r  <= 1'b0;
      tcm_hit_r  <= 1'b0;
      tcm_miss_r <= 1'b0;
    end else begin
      em_hit_r   <= lookup && em_hit;
      em_miss_r  <= lookup && !em_hit;
      tcm_hit_r  <= lookup && tcm_hit;
      tcm_miss_r <= lookup && !tcm_hit;
    end
  end

  assign o_em_hit   = em_hit_r;
  assign o_em_miss  = em_miss_r;
  assign o_tcm_hit  = tcm_hit_r;
  assign o_tcm_miss = tcm_miss_r;

  // ===========================================================================
  // Cycles 5 to 7: action engine
  // ===========================================================================
  src_space_t                       src_ops;
  logic                             act_sal_enable;
  logic       [SAL_INSTR_SEL_W-1:0] act_sal_instr;
  logic       [       NUM_CONT-1:0] act_write;
  hv_t                              act_value;
  logic                             act_ctrl_write;
  ctrl_t                            act_ctrl;
  logic       [   MAINT_DATA_W-1:0] act_maint_data;
  logic                             act_maint_single;
  logic                             act_maint_double;
  ecc_event_t                       act_ecc;

  assign src_ops = source_space(
      slot_r[CYC_OPS].body.hv[NUM_CONT-1:0], slot_r[CYC_OPS].meta, slot_r[CYC_OPS].ctrl
  );

  mi_act u_act (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_read        (lookup),
      .i_action      (action),
      .i_maint_valid (route_r[CYC_RESULT].act),
      .i_maint       (slot_r[CYC_RESULT].body.maint.req),
      .i_src         (src_ops),
      .i_data        (action_data_r),
      .i_hit         (hit_r),
      .o_sal_enable  (act_sal_enable),
      .o_sal_instr   (act_sal_instr),
      .o_write       (act_write),
      .o_value       (act_value),
      .o_ctrl_write  (act_ctrl_write),
      .o_ctrl        (act_ctrl),
      .o_maint_data  (act_maint_data),
      .o_maint_single(act_maint_single),
      .o_maint_double(act_maint_double),
      .i_sweep_active(i_sweep_active),
      .i_sweep_addr  (i_sweep_addr),
      .o_ecc         (act_ecc)
  );

  // ===========================================================================
  // Cycles 1 to 7: stateful ALU
  // ===========================================================================
  // Table writes and reads run as instructions on the same path as frames: a
  // write sets both halves, a read or scrub keeps them, and only the read
  // leaves the array unwritten.
  maint_t                    sal_maint;
  logic                      sal_op_valid;
  logic                      sal_op_write;
  logic                      sal_op_scrub;
  sal_instr_t                sal_instr;
  logic       [  CONT_W-1:0] sal_cmp_value;
  logic       [  CONT_W-1:0] sal_lo_value;
  logic       [  CONT_W-1:0] sal_hi_value;
  logic                      sal_valid;
  logic       [2*CONT_W-1:0] sal_old;
  logic       [  CONT_W-1:0] sal_out;
  logic                      sal_pred;
  logic                      sal_ecc_single;
  logic                      sal_ecc_double;
  ecc_event_t                sal_ecc;

  assign sal_maint = slot_r[CYC_OPS].body.maint.req;

  always_comb begin
    if (route_r[CYC_OPS].sal) begin
      sal_op_valid       = 1'b1;
      sal_op_write       = (sal_maint.op != MOP_READ);
      sal_op_scrub       = (sal_maint.op == MOP_SCRUB);
      sal_instr          = '0;
      sal_instr.cmp      = CMP_TRUE;
      sal_instr.lo_true  = (sal_maint.op == MOP_WRITE) ? UPD_SET : UPD_KEEP;
      sal_instr.hi_true  = sal_instr.lo_true;
      sal_instr.lo_false = UPD_KEEP;
      sal_instr.hi_false = UPD_KEEP;
      sal_instr.out_sel  = OUT_OLD_LO;
      sal_cmp_value      = '0;
      sal_lo_value       = sal_maint.data[SAL_LO_WORD*CONT_W+:CONT_W];
      sal_hi_value       = sal_maint.data[SAL_HI_WORD*CONT_W+:CONT_W];
    end else begin
      sal_op_valid  = act_sal_enable;
      sal_op_write  = 1'b1;
      sal_op_scrub  = 1'b0;
      sal_instr     = cfg.sal_instr[act_sal_instr];
      sal_cmp_value = operand_value(src_ops, action_data_r, sal_instr.cmp_opnd);
      sal_lo_value  = operand_value(src_ops, action_data_r, sal_instr.lo_opnd);
      sal_hi_value  = operand_value(src_ops, action_data_r, sal_instr.hi_opnd);
    end
  end

  mi_sal #(
      .WORDS   (SAL_WORDS),
      .HALF_W  (CONT_W),
      .RD_TO_EX(SAL_RD_TO_EX)
  ) u_sal (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_rd_valid    (route_r[CYC_LOOKUP].active || route_r[CYC_LOOKUP].sal),
      .i_rd_index    (sal_index_r),
      .i_op_valid    (sal_op_valid),
      .i_op_write    (sal_op_write),
      .i_op_scrub    (sal_op_scrub),
      .i_instr       (sal_instr),
      .i_cmp_value   (sal_cmp_value),
      .i_lo_value    (sal_lo_value),
      .i_hi_value    (sal_hi_value),
      .o_valid       (sal_valid),
      .o_old         (sal_old),
      .o_out         (sal_out),
      .o_pred        (sal_pred),
      .o_ecc_single  (sal_ecc_single),
      .o_ecc_double  (sal_ecc_double),
      .i_sweep_active(i_sweep_active),
      .i_sweep_addr  (i_sweep_addr),
      .o_ecc         (sal_ecc)
  );

  // ===========================================================================
  // Cycle 7: write-back
  // ===========================================================================
  // Operation results first, then the stateful ALU output and predicate,
  // which win over them.
  always_comb begin
    slot_out = slot_r[CYC_EXEC];

    if (route_r[CYC_EXEC].active) begin
      for (int c = 0; c < NUM_CONT; c++) begin
        if (act_write[c]) begin
          slot_out.body.hv[c] = act_value[c];
          slot_out.dirty[c]   = 1'b1;
        end
      end
      if (act_ctrl_write) begin
        slot_out.ctrl = act_ctrl;
      end
      for (int c = 0; c < NUM_CONT; c++) begin
        if (sal_valid && cfg.sal_ctrl.out_enable && (32'(cfg.sal_ctrl.out_cont) == c)) begin
          slot_out.body.hv[c] = sal_out;
          slot_out.dirty[c]   = 1'b1;
        end
      end
      if (sal_valid && cfg.sal_ctrl.pred_enable) begin
        slot_out.ctrl.pred[cfg.sal_ctrl.pred_bit] = sal_pred;
      end
    end

    if (route_r[CYC_EXEC].act) begin
      slot_out.body.maint.req = maint_complete(slot_r[CYC_EXEC].body.maint.req, act_maint_single,
                                               act_maint_double, act_maint_data);
    end

    if (route_r[CYC_EXEC].sal) begin
      slot_out.body.maint.req = maint_complete(slot_r[CYC_EXEC].body.maint.req, sal_ecc_single,
                                               sal_ecc_double, words_from_sal(sal_old));
    end
  end

  // ===========================================================================
  // Errors
  // ===========================================================================
  always_comb begin
    o_ecc              = '0;
    o_ecc[RAM_EM0]     = em_ecc[0];
    o_ecc[RAM_EM1]     = em_ecc[1];
    o_ecc[RAM_TCM_RES] = tcm_ecc;
    o_ecc[RAM_ACT]     = act_ecc;
    o_ecc[RAM_SAL]     = sal_ecc;

    // A table write replaces the word without using it, so its read logs
    // nothing
    if (route_r[CYC_EXEC].sal && (slot_r[CYC_EXEC].body.maint.req.op == MOP_WRITE)) begin
      o_ecc[RAM_SAL].corrected   = 1'b0;
      o_ecc[RAM_SAL].uncorrected = 1'b0;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
  logic [$clog2(CYC_OUT+1)-1:0] settle_r;
  logic                         settled;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      settle_r <= '0;
    end else if (!settled) begin
      settle_r <= settle_r + 1'b1;
    end
  end

  assign settled = (32'(settle_r) == CYC_OUT);

  logic unused_fields;
  assign unused_fields = ^{
    slot_r[CYC_OUT].kind, sal_maint.table_id, sal_maint.stage, sal_maint.index, sal_maint.done,
    sal_maint.ecc_single, sal_maint.ecc_double
  };

  a_kind_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) settled |-> o_slot.kind == $past(
      i_slot.kind, CYC_OUT
  ))
  else $error("mi_stage: slot kind changed or slot lost");

  a_pass_unchanged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) settled && $past(
      i_slot.kind == SLOT_FRAME && !route_in.active, CYC_OUT
  ) |-> o_slot == $past(
      i_slot, CYC_OUT
  ))
  else $error("mi_stage: skipped or disabled frame was changed");

  a_route_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(route_in))
  else $error("mi_stage: slot routed to two units");

  a_em_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_em_hit && o_em_miss))
  else $error("mi_stage: exact-match hit and miss in one lookup");

  a_tcm_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_tcm_hit && o_tcm_miss))
  else $error("mi_stage: ternary hit and miss in one lookup");

  a_sal_with_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      sal_valid |-> route_r[CYC_EXEC].active || route_r[CYC_EXEC].sal)
  else $error("mi_stage: stateful ALU result without its slot");

  a_maint_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) settled && $past(
      route_in.act || route_in.sal, CYC_OUT
  ) |-> o_slot.body.maint.req.done)
  else $error("mi_stage: maintenance slot left without done");

endmodule
