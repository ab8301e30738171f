// =============================================================================
// gate_mi_prs.sv : mi_prs netlist with outputs delayed past the edge
// =============================================================================

`timescale 1ns / 1ps

// The cell models change their outputs at the clock edge with zero delay, so
// a testbench that samples at that edge would race them. The outputs are
// delayed by 1 ps here, which leaves the testbench the values of the RTL.
module mi_prs
  import mi_pkg::*;
(
    input  logic     i_clk,
    input  logic     i_rst_n,
    input  rx_slot_t i_slot,
    output hp_slot_t o_slot,
    output hp_side_t o_side,
    input  rb_req_t  i_rb_req,
    output rb_rsp_t  o_rb_rsp,
    input  logic     i_switch_pending,
    output logic     o_active_bank
);

  hp_slot_t slot;
  hp_side_t side;
  rb_rsp_t  rb_rsp;
  logic     active_bank;

  mi_prs_netlist u_netlist (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_slot          (i_slot),
      .o_slot          (slot),
      .o_side          (side),
      .i_rb_req        (i_rb_req),
      .o_rb_rsp        (rb_rsp),
      .i_switch_pending(i_switch_pending),
      .o_active_bank   (active_bank)
  );

  assign #1ps o_slot        = slot;
  assign #1ps o_side        = side;
  assign #1ps o_rb_rsp      = rb_rsp;
  assign #1ps o_active_bank = active_bank;

endmodule
