// =============================================================================
// gate_mi_rx.sv : mi_rx netlist with outputs delayed past the edge
// =============================================================================

`timescale 1ns / 1ps

// The cell models change their outputs at the clock edge with zero delay, so
// a testbench that samples at that edge would race them. The outputs are
// delayed by 1 ps here, which leaves the testbench the values of the RTL.
module mi_rx
  import mi_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_s_tvalid,
    output logic                       o_s_tready,
    input  logic          [DATA_W-1:0] i_s_tdata,
    input  logic          [KEEP_W-1:0] i_s_tkeep,
    input  logic                       i_s_tlast,
    input  logic                       i_s_sof,
    input  sideband_t                  i_s_sb,
    input  rb_req_t                    i_rb_req,
    output rb_rsp_t                    o_rb_rsp,
    input  logic                       i_sweep_active,
    input  logic                       i_maint_valid,
    input  maint_t                     i_maint,
    input  logic                       i_maint_long,
    output logic                       o_maint_ready,
    output rx_slot_t                   o_slot,
    output logic                       o_dl_push,
    output dl_beat_t                   o_dl_beat,
    input  logic          [       8:0] i_dl_used,
    input  logic                       i_hrf_pop,
    output frame_events_t              o_events
);

  logic          s_tready;
  rb_rsp_t       rb_rsp;
  logic          maint_ready;
  rx_slot_t      slot;
  logic          dl_push;
  dl_beat_t      dl_beat;
  frame_events_t events;

  mi_rx_netlist u_netlist (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_s_tvalid    (i_s_tvalid),
      .o_s_tready    (s_tready),
      .i_s_tdata     (i_s_tdata),
      .i_s_tkeep     (i_s_tkeep),
      .i_s_tlast     (i_s_tlast),
      .i_s_sof       (i_s_sof),
      .i_s_sb        (i_s_sb),
      .i_rb_req      (i_rb_req),
      .o_rb_rsp      (rb_rsp),
      .i_sweep_active(i_sweep_active),
      .i_maint_valid (i_maint_valid),
      .i_maint       (i_maint),
      .i_maint_long  (i_maint_long),
      .o_maint_ready (maint_ready),
      .o_slot        (slot),
      .o_dl_push     (dl_push),
      .o_dl_beat     (dl_beat),
      .i_dl_used     (i_dl_used),
      .i_hrf_pop     (i_hrf_pop),
      .o_events      (events)
  );

  assign #1ps o_s_tready    = s_tready;
  assign #1ps o_rb_rsp      = rb_rsp;
  assign #1ps o_maint_ready = maint_ready;
  assign #1ps o_slot        = slot;
  assign #1ps o_dl_push     = dl_push;
  assign #1ps o_dl_beat     = dl_beat;
  assign #1ps o_events      = events;

endmodule
