// =============================================================================
// gate_mi_top.sv : mi_top netlist with outputs delayed past the edge
// =============================================================================

`timescale 1ns / 1ps

// The cell models change their outputs at the clock edge with zero delay, so
// a testbench that samples at that edge would race them. The outputs are
// delayed by 1 ps here, which leaves the testbench the values of the RTL.
module mi_top
  import mi_pkg::*;
(
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  logic [   TIME_W-1:0] i_time_ns,
    // Frame in
    input  logic                 i_s_tvalid,
    output logic                 o_s_tready,
    input  logic [   DATA_W-1:0] i_s_tdata,
    input  logic [   KEEP_W-1:0] i_s_tkeep,
    input  logic                 i_s_tlast,
    input  logic                 i_s_sof,
    input  logic [   PORT_W-1:0] i_s_ig_port,
    input  logic [   PORT_W-1:0] i_s_eg_port,
    input  logic [    QID_W-1:0] i_s_qid,
    input  logic [  DEPTH_W-1:0] i_s_enq_depth,
    input  logic [  DEPTH_W-1:0] i_s_deq_depth,
    input  logic [     TS_W-1:0] i_s_ig_ts,
    input  logic                 i_s_err,
    // Frame out
    output logic                 o_m_tvalid,
    input  logic                 i_m_tready,
    output logic [   DATA_W-1:0] o_m_tdata,
    output logic [   KEEP_W-1:0] o_m_tkeep,
    output logic                 o_m_tlast,
    output logic                 o_m_sof,
    output logic [   PORT_W-1:0] o_m_eg_port,
    output logic [    QID_W-1:0] o_m_qid,
    output logic                 o_m_err,
    // Report out
    output logic                 o_r_tvalid,
    input  logic                 i_r_tready,
    output logic [   DATA_W-1:0] o_r_tdata,
    output logic [   KEEP_W-1:0] o_r_tkeep,
    output logic                 o_r_tlast,
    output logic                 o_r_sof,
    output logic [          1:0] o_r_collector,
    // Programming
    input  logic                 i_axil_awvalid,
    output logic                 o_axil_awready,
    input  logic [RB_ADDR_W-1:0] i_axil_awaddr,
    input  logic [          2:0] i_axil_awprot,
    input  logic                 i_axil_wvalid,
    output logic                 o_axil_wready,
    input  logic [         31:0] i_axil_wdata,
    input  logic [          3:0] i_axil_wstrb,
    output logic                 o_axil_bvalid,
    input  logic                 i_axil_bready,
    output logic [          1:0] o_axil_bresp,
    input  logic                 i_axil_arvalid,
    output logic                 o_axil_arready,
    input  logic [RB_ADDR_W-1:0] i_axil_araddr,
    input  logic [          2:0] i_axil_arprot,
    output logic                 o_axil_rvalid,
    input  logic                 i_axil_rready,
    output logic [         31:0] o_axil_rdata,
    output logic [          1:0] o_axil_rresp,
    // Interrupt
    output logic                 o_irq
);

  // ===========================================================================
  // Netlist outputs
  // ===========================================================================
  logic              s_tready;
  logic              m_tvalid;
  logic [DATA_W-1:0] m_tdata;
  logic [KEEP_W-1:0] m_tkeep;
  logic              m_tlast;
  logic              m_sof;
  logic [PORT_W-1:0] m_eg_port;
  logic [ QID_W-1:0] m_qid;
  logic              m_err;
  logic              r_tvalid;
  logic [DATA_W-1:0] r_tdata;
  logic [KEEP_W-1:0] r_tkeep;
  logic              r_tlast;
  logic              r_sof;
  logic [       1:0] r_collector;
  logic              axil_awready;
  logic              axil_wready;
  logic              axil_bvalid;
  logic [       1:0] axil_bresp;
  logic              axil_arready;
  logic              axil_rvalid;
  logic [      31:0] axil_rdata;
  logic [       1:0] axil_rresp;
  logic              irq;

  mi_top_netlist u_netlist (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_time_ns     (i_time_ns),
      .i_s_tvalid    (i_s_tvalid),
      .o_s_tready    (s_tready),
      .i_s_tdata     (i_s_tdata),
      .i_s_tkeep     (i_s_tkeep),
      .i_s_tlast     (i_s_tlast),
      .i_s_sof       (i_s_sof),
      .i_s_ig_port   (i_s_ig_port),
      .i_s_eg_port   (i_s_eg_port),
      .i_s_qid       (i_s_qid),
      .i_s_enq_depth (i_s_enq_depth),
      .i_s_deq_depth (i_s_deq_depth),
      .i_s_ig_ts     (i_s_ig_ts),
      .i_s_err       (i_s_err),
      .o_m_tvalid    (m_tvalid),
      .i_m_tready    (i_m_tready),
      .o_m_tdata     (m_tdata),
      .o_m_tkeep     (m_tkeep),
      .o_m_tlast     (m_tlast),
      .o_m_sof       (m_sof),
      .o_m_eg_port   (m_eg_port),
      .o_m_qid       (m_qid),
      .o_m_err       (m_err),
      .o_r_tvalid    (r_tvalid),
      .i_r_tready    (i_r_tready),
      .o_r_tdata     (r_tdata),
      .o_r_tkeep     (r_tkeep),
      .o_r_tlast     (r_tlast),
      .o_r_sof       (r_sof),
      .o_r_collector (r_collector),
      .i_axil_awvalid(i_axil_awvalid),
      .o_axil_awready(axil_awready),
      .i_axil_awaddr (i_axil_awaddr),
      .i_axil_awprot (i_axil_awprot),
      .i_axil_wvalid (i_axil_wvalid),
      .o_axil_wready (axil_wready),
      .i_axil_wdata  (i_axil_wdata),
      .i_axil_wstrb  (i_axil_wstrb),
      .o_axil_bvalid (axil_bvalid),
      .i_axil_bready (i_axil_bready),
      .o_axil_bresp  (axil_bresp),
      .i_axil_arvalid(i_axil_arvalid),
      .o_axil_arready(axil_arready),
      .i_axil_araddr (i_axil_araddr),
      .i_axil_arprot (i_axil_arprot),
      .o_axil_rvalid (axil_rvalid),
      .i_axil_rready (i_axil_rready),
      .o_axil_rdata  (axil_rdata),
      .o_axil_rresp  (axil_rresp),
      .o_irq         (irq)
  );

  assign #1ps o_s_tready     = s_tready;
  assign #1ps o_m_tvalid     = m_tvalid;
  assign #1ps o_m_tdata      = m_tdata;
  assign #1ps o_m_tkeep      = m_tkeep;
  assign #1ps o_m_tlast      = m_tlast;
  assign #1ps o_m_sof        = m_sof;
  assign #1ps o_m_eg_port    = m_eg_port;
  assign #1ps o_m_qid        = m_qid;
  assign #1ps o_m_err        = m_err;
  assign #1ps o_r_tvalid     = r_tvalid;
  assign #1ps o_r_tdata      = r_tdata;
  assign #1ps o_r_tkeep      = r_tkeep;
  assign #1ps o_r_tlast      = r_tlast;
  assign #1ps o_r_sof        = r_sof;
  assign #1ps o_r_collector  = r_collector;
  assign #1ps o_axil_awready = axil_awready;
  assign #1ps o_axil_wready  = axil_wready;
  assign #1ps o_axil_bvalid  = axil_bvalid;
  assign #1ps o_axil_bresp   = axil_bresp;
  assign #1ps o_axil_arready = axil_arready;
  assign #1ps o_axil_rvalid  = axil_rvalid;
  assign #1ps o_axil_rdata   = axil_rdata;
  assign #1ps o_axil_rresp   = axil_rresp;
  assign #1ps o_irq          = irq;

endmodule
