// =============================================================================
// gate_mi_dep.sv : mi_dep netlist with outputs delayed past the edge
// =============================================================================

`timescale 1ns / 1ps

// The cell models change their outputs at the clock edge with zero delay, so
// a testbench that samples at that edge would race them. The outputs are
// delayed by 1 ps here, which leaves the testbench the values of the RTL.
module mi_dep
  import mi_pkg::*;
(
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    // Header-result FIFO
    input  logic                           i_hrf_valid,
    input  hrf_entry_t                     i_hrf,
    output logic                           o_hrf_ready,
    // Block FIFO
    input  logic                           i_blk_valid,
    input  block_info_t                    i_blk,
    output logic                           o_blk_ready,
    // Delay line
    input  logic                           i_dl_valid,
    input  dl_beat_t                       i_dl_beat,
    output logic                           o_dl_ready,
    // Frame out
    output logic                           o_m_tvalid,
    input  logic                           i_m_tready,
    output logic          [    DATA_W-1:0] o_m_tdata,
    output logic          [    KEEP_W-1:0] o_m_tkeep,
    output logic                           o_m_tlast,
    output logic                           o_m_sof,
    output logic          [    PORT_W-1:0] o_m_eg_port,
    output logic          [     QID_W-1:0] o_m_qid,
    output logic                           o_m_err,
    output logic          [KEEP_CNT_W-1:0] o_m_bytes,
    // Report request
    output logic                           o_rpt_valid,
    output rpt_req_t                       o_rpt,
    output frame_events_t                  o_events
);

  logic                           hrf_ready;
  logic                           blk_ready;
  logic                           dl_ready;
  logic                           m_tvalid;
  logic          [    DATA_W-1:0] m_tdata;
  logic          [    KEEP_W-1:0] m_tkeep;
  logic                           m_tlast;
  logic                           m_sof;
  logic          [    PORT_W-1:0] m_eg_port;
  logic          [     QID_W-1:0] m_qid;
  logic                           m_err;
  logic          [KEEP_CNT_W-1:0] m_bytes;
  logic                           rpt_valid;
  rpt_req_t                       rpt;
  frame_events_t                  events;

  mi_dep_netlist u_netlist (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_hrf_valid(i_hrf_valid),
      .i_hrf      (i_hrf),
      .o_hrf_ready(hrf_ready),
      .i_blk_valid(i_blk_valid),
      .i_blk      (i_blk),
      .o_blk_ready(blk_ready),
      .i_dl_valid (i_dl_valid),
      .i_dl_beat  (i_dl_beat),
      .o_dl_ready (dl_ready),
      .o_m_tvalid (m_tvalid),
      .i_m_tready (i_m_tready),
      .o_m_tdata  (m_tdata),
      .o_m_tkeep  (m_tkeep),
      .o_m_tlast  (m_tlast),
      .o_m_sof    (m_sof),
      .o_m_eg_port(m_eg_port),
      .o_m_qid    (m_qid),
      .o_m_err    (m_err),
      .o_m_bytes  (m_bytes),
      .o_rpt_valid(rpt_valid),
      .o_rpt      (rpt),
      .o_events   (events)
  );

  assign #1ps o_hrf_ready = hrf_ready;
  assign #1ps o_blk_ready = blk_ready;
  assign #1ps o_dl_ready  = dl_ready;
  assign #1ps o_m_tvalid  = m_tvalid;
  assign #1ps o_m_tdata   = m_tdata;
  assign #1ps o_m_tkeep   = m_tkeep;
  assign #1ps o_m_tlast   = m_tlast;
  assign #1ps o_m_sof     = m_sof;
  assign #1ps o_m_eg_port = m_eg_port;
  assign #1ps o_m_qid     = m_qid;
  assign #1ps o_m_err     = m_err;
  assign #1ps o_m_bytes   = m_bytes;
  assign #1ps o_rpt_valid = rpt_valid;
  assign #1ps o_rpt       = rpt;
  assign #1ps o_events    = events;

endmodule
