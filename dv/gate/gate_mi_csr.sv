// =============================================================================
// gate_mi_csr.sv : mi_csr netlist with outputs delayed past the edge
// =============================================================================

`timescale 1ns / 1ps

// The cell models change their outputs at the clock edge with zero delay, so
// a testbench that samples at that edge would race them. The outputs are
// delayed by 1 ps here, which leaves the testbench the values of the RTL.
module mi_csr
  import mi_pkg::*;
  import mi_csr_pkg::*;
(
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic                             i_axil_awvalid,
    output logic                             o_axil_awready,
    input  logic          [   RB_ADDR_W-1:0] i_axil_awaddr,
    input  logic          [  AXI_PROT_W-1:0] i_axil_awprot,
    input  logic                             i_axil_wvalid,
    output logic                             o_axil_wready,
    input  logic          [  AXI_DATA_W-1:0] i_axil_wdata,
    input  logic          [  AXI_STRB_W-1:0] i_axil_wstrb,
    output logic                             o_axil_bvalid,
    input  logic                             i_axil_bready,
    output logic          [  AXI_RESP_W-1:0] o_axil_bresp,
    input  logic                             i_axil_arvalid,
    output logic                             o_axil_arready,
    input  logic          [   RB_ADDR_W-1:0] i_axil_araddr,
    input  logic          [  AXI_PROT_W-1:0] i_axil_arprot,
    output logic                             o_axil_rvalid,
    input  logic                             i_axil_rready,
    output logic          [  AXI_DATA_W-1:0] o_axil_rdata,
    output logic          [  AXI_RESP_W-1:0] o_axil_rresp,
    output rb_req_t                          o_rb_req,
    input  rb_rsp_t                          i_rb_rsp,
    output logic                             o_sweep_active,
    output logic          [SWEEP_ADDR_W-1:0] o_sweep_addr,
    output logic                             o_maint_valid,
    output maint_t                           o_maint,
    output logic                             o_maint_long,
    input  logic                             i_maint_ready,
    input  logic                             i_maint_done,
    input  maint_t                           i_maint_result,
    output logic                             o_switch_pending,
    input  logic                             i_active_bank,
    input  frame_events_t                    i_events,
    input  logic          [  NUM_STAGES-1:0] i_em_hit,
    input  logic          [  NUM_STAGES-1:0] i_em_miss,
    input  logic          [  NUM_STAGES-1:0] i_tcm_hit,
    input  logic          [  NUM_STAGES-1:0] i_tcm_miss,
    input  ecc_event_t    [    NUM_RAMS-1:0] i_ecc,
    output global_ctrl_t                     o_ctrl,
    output logic                             o_irq
);

  logic                            axil_awready;
  logic                            axil_wready;
  logic                            axil_bvalid;
  logic         [  AXI_RESP_W-1:0] axil_bresp;
  logic                            axil_arready;
  logic                            axil_rvalid;
  logic         [  AXI_DATA_W-1:0] axil_rdata;
  logic         [  AXI_RESP_W-1:0] axil_rresp;
  rb_req_t                         rb_req;
  logic                            sweep_active;
  logic         [SWEEP_ADDR_W-1:0] sweep_addr;
  logic                            maint_valid;
  maint_t                          maint;
  logic                            maint_long;
  logic                            switch_pending;
  global_ctrl_t                    ctrl;
  logic                            irq;

  mi_csr_netlist u_netlist (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_axil_awvalid  (i_axil_awvalid),
      .o_axil_awready  (axil_awready),
      .i_axil_awaddr   (i_axil_awaddr),
      .i_axil_awprot   (i_axil_awprot),
      .i_axil_wvalid   (i_axil_wvalid),
      .o_axil_wready   (axil_wready),
      .i_axil_wdata    (i_axil_wdata),
      .i_axil_wstrb    (i_axil_wstrb),
      .o_axil_bvalid   (axil_bvalid),
      .i_axil_bready   (i_axil_bready),
      .o_axil_bresp    (axil_bresp),
      .i_axil_arvalid  (i_axil_arvalid),
      .o_axil_arready  (axil_arready),
      .i_axil_araddr   (i_axil_araddr),
      .i_axil_arprot   (i_axil_arprot),
      .o_axil_rvalid   (axil_rvalid),
      .i_axil_rready   (i_axil_rready),
      .o_axil_rdata    (axil_rdata),
      .o_axil_rresp    (axil_rresp),
      .o_rb_req        (rb_req),
      .i_rb_rsp        (i_rb_rsp),
      .o_sweep_active  (sweep_active),
      .o_sweep_addr    (sweep_addr),
      .o_maint_valid   (maint_valid),
      .o_maint         (maint),
      .o_maint_long    (maint_long),
      .i_maint_ready   (i_maint_ready),
      .i_maint_done    (i_maint_done),
      .i_maint_result  (i_maint_result),
      .o_switch_pending(switch_pending),
      .i_active_bank   (i_active_bank),
      .i_events        (i_events),
      .i_em_hit        (i_em_hit),
      .i_em_miss       (i_em_miss),
      .i_tcm_hit       (i_tcm_hit),
      .i_tcm_miss      (i_tcm_miss),
      .i_ecc           (i_ecc),
      .o_ctrl          (ctrl),
      .o_irq           (irq)
  );

  assign #1ps o_axil_awready   = axil_awready;
  assign #1ps o_axil_wready    = axil_wready;
  assign #1ps o_axil_bvalid    = axil_bvalid;
  assign #1ps o_axil_bresp     = axil_bresp;
  assign #1ps o_axil_arready   = axil_arready;
  assign #1ps o_axil_rvalid    = axil_rvalid;
  assign #1ps o_axil_rdata     = axil_rdata;
  assign #1ps o_axil_rresp     = axil_rresp;
  assign #1ps o_rb_req         = rb_req;
  assign #1ps o_sweep_active   = sweep_active;
  assign #1ps o_sweep_addr     = sweep_addr;
  assign #1ps o_maint_valid    = maint_valid;
  assign #1ps o_maint          = maint;
  assign #1ps o_maint_long     = maint_long;
  assign #1ps o_switch_pending = switch_pending;
  assign #1ps o_ctrl           = ctrl;
  assign #1ps o_irq            = irq;

endmodule
