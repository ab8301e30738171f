// =============================================================================
// gate_mi_rpt.sv : mi_rpt netlist with outputs delayed past the edge
// =============================================================================

`timescale 1ns / 1ps

// The cell models change their outputs at the clock edge with zero delay, so
// a testbench that samples at that edge would race them. The outputs are
// delayed by 1 ps here, which leaves the testbench the values of the RTL.
module mi_rpt
  import mi_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic          [TIME_W-1:0] i_time_ns,
    input  logic                       i_req_valid,
    input  rpt_req_t                   i_req,
    output logic                       o_r_tvalid,
    input  logic                       i_r_tready,
    output logic          [DATA_W-1:0] o_r_tdata,
    output logic          [KEEP_W-1:0] o_r_tkeep,
    output logic                       o_r_tlast,
    output logic                       o_r_sof,
    output logic          [       1:0] o_r_collector,
    input  logic                       i_rpt_enable,
    input  logic          [      31:0] i_node_id,
    input  rb_req_t                    i_rb_req,
    output rb_rsp_t                    o_rb_rsp,
    output frame_events_t              o_events
);

  logic                       r_tvalid;
  logic          [DATA_W-1:0] r_tdata;
  logic          [KEEP_W-1:0] r_tkeep;
  logic                       r_tlast;
  logic                       r_sof;
  logic          [       1:0] r_collector;
  rb_rsp_t                    rb_rsp;
  frame_events_t              events;

  mi_rpt_netlist u_netlist (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_time_ns    (i_time_ns),
      .i_req_valid  (i_req_valid),
      .i_req        (i_req),
      .o_r_tvalid   (r_tvalid),
      .i_r_tready   (i_r_tready),
      .o_r_tdata    (r_tdata),
      .o_r_tkeep    (r_tkeep),
      .o_r_tlast    (r_tlast),
      .o_r_sof      (r_sof),
      .o_r_collector(r_collector),
      .i_rpt_enable (i_rpt_enable),
      .i_node_id    (i_node_id),
      .i_rb_req     (i_rb_req),
      .o_rb_rsp     (rb_rsp),
      .o_events     (events)
  );

  assign #1ps o_r_tvalid    = r_tvalid;
  assign #1ps o_r_tdata     = r_tdata;
  assign #1ps o_r_tkeep     = r_tkeep;
  assign #1ps o_r_tlast     = r_tlast;
  assign #1ps o_r_sof       = r_sof;
  assign #1ps o_r_collector = r_collector;
  assign #1ps o_rb_rsp      = rb_rsp;
  assign #1ps o_events      = events;

endmodule
