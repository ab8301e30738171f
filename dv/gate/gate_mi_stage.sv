// =============================================================================
// gate_mi_stage.sv : mi_stage netlist with outputs delayed past the edge
// =============================================================================

`timescale 1ns / 1ps

// The cell models change their outputs at the clock edge with zero delay, so
// a testbench that samples at that edge would race them. The outputs are
// delayed by 1 ps here, which leaves the testbench the values of the RTL.
// The netlist is synthesized with the default STAGE of 0, the one stage of
// the reduced top.
module mi_stage
  import mi_pkg::*;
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
    input  logic       [              13:0] i_sweep_addr,
    output ecc_event_t [RAMS_PER_STAGE-1:0] o_ecc,
    output logic                            o_em_hit,
    output logic                            o_em_miss,
    output logic                            o_tcm_hit,
    output logic                            o_tcm_miss
);

  hp_slot_t                        slot;
  rb_rsp_t                         rb_rsp;
  ecc_event_t [RAMS_PER_STAGE-1:0] ecc;
  logic                            em_hit;
  logic                            em_miss;
  logic                            tcm_hit;
  logic                            tcm_miss;

  mi_stage_netlist u_netlist (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_slot        (i_slot),
      .o_slot        (slot),
      .i_rb_req      (i_rb_req),
      .o_rb_rsp      (rb_rsp),
      .i_sweep_active(i_sweep_active),
      .i_sweep_addr  (i_sweep_addr),
      .o_ecc         (ecc),
      .o_em_hit      (em_hit),
      .o_em_miss     (em_miss),
      .o_tcm_hit     (tcm_hit),
      .o_tcm_miss    (tcm_miss)
  );

  assign #1ps o_slot     = slot;
  assign #1ps o_rb_rsp   = rb_rsp;
  assign #1ps o_ecc      = ecc;
  assign #1ps o_em_hit   = em_hit;
  assign #1ps o_em_miss  = em_miss;
  assign #1ps o_tcm_hit  = tcm_hit;
  assign #1ps o_tcm_miss = tcm_miss;

  initial begin
    if (STAGE != 0) $fatal(1, "the mi_stage netlist is of stage 0 only, not %0d", STAGE);
  end

endmodule
