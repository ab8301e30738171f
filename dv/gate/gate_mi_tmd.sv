// =============================================================================
// gate_mi_tmd.sv : mi_tmd netlist with outputs delayed past the edge
// =============================================================================

`timescale 1ns / 1ps

// The cell models change their outputs at the clock edge with zero delay, so
// a testbench that samples at that edge would race them. The outputs are
// delayed by 1 ps here, which leaves the testbench the values of the RTL.
module mi_tmd
  import mi_pkg::*;
#(
    localparam int BYTES_W = $clog2(BEAT_BYTES + 1)
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic          [ TIME_W-1:0] i_time_ns,
    input  hp_slot_t                    i_slot,
    output hp_slot_t                    o_slot,
    output tel_result_t                 o_tel,
    input  rb_req_t                     i_rb_req,
    output rb_rsp_t                     o_rb_rsp,
    output logic          [       31:0] o_node_id,
    input  logic                        i_tx_beat,
    input  logic          [LPORT_W-1:0] i_tx_lport,
    input  logic          [BYTES_W-1:0] i_tx_bytes,
    output frame_events_t               o_events
);

  hp_slot_t             slot;
  tel_result_t          tel;
  rb_rsp_t              rb_rsp;
  logic          [31:0] node_id;
  frame_events_t        events;

  mi_tmd_netlist u_netlist (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_time_ns (i_time_ns),
      .i_slot    (i_slot),
      .o_slot    (slot),
      .o_tel     (tel),
      .i_rb_req  (i_rb_req),
      .o_rb_rsp  (rb_rsp),
      .o_node_id (node_id),
      .i_tx_beat (i_tx_beat),
      .i_tx_lport(i_tx_lport),
      .i_tx_bytes(i_tx_bytes),
      .o_events  (events)
  );

  assign #1ps o_slot    = slot;
  assign #1ps o_tel     = tel;
  assign #1ps o_rb_rsp  = rb_rsp;
  assign #1ps o_node_id = node_id;
  assign #1ps o_events  = events;

endmodule
