// =============================================================================
// gate_mi_fw.sv : mi_fw netlist with outputs delayed past the edge
// =============================================================================

`timescale 1ns / 1ps

// The cell models change their outputs at the clock edge with zero delay, so
// a testbench that samples at that edge would race them. The outputs are
// delayed by 1 ps here, which leaves the testbench the values of the RTL.
module mi_fw
  import mi_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic       [TIME_W-1:0] i_time_ns,
    input  hp_slot_t                i_slot,
    input  logic                    i_fw_enable,
    output logic                    o_report,
    output logic       [       7:0] o_reasons,
    output logic       [       1:0] o_collector,
    output maint_t                  o_maint,
    input  rb_req_t                 i_rb_req,
    output rb_rsp_t                 o_rb_rsp,
    input  logic                    i_sweep_active,
    input  logic       [      13:0] i_sweep_addr,
    output ecc_event_t              o_ecc
);

  logic             report;
  logic       [7:0] reasons;
  logic       [1:0] collector;
  maint_t           maint;
  rb_rsp_t          rb_rsp;
  ecc_event_t       ecc;

  mi_fw_netlist u_netlist (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_time_ns     (i_time_ns),
      .i_slot        (i_slot),
      .i_fw_enable   (i_fw_enable),
      .o_report      (report),
      .o_reasons     (reasons),
      .o_collector   (collector),
      .o_maint       (maint),
      .i_rb_req      (i_rb_req),
      .o_rb_rsp      (rb_rsp),
      .i_sweep_active(i_sweep_active),
      .i_sweep_addr  (i_sweep_addr),
      .o_ecc         (ecc)
  );

  assign #1ps o_report    = report;
  assign #1ps o_reasons   = reasons;
  assign #1ps o_collector = collector;
  assign #1ps o_maint     = maint;
  assign #1ps o_rb_rsp    = rb_rsp;
  assign #1ps o_ecc       = ecc;

endmodule
