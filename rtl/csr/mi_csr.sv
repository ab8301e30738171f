// =============================================================================
// mi_csr.sv : configuration unit top
// =============================================================================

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

  // ===========================================================================
  // Input registers
  // ===========================================================================
  // Event and error pulses come from every corner of the block, so they are
  // registered once here before they are counted.
  frame_events_t                  events_r;
  logic          [NUM_STAGES-1:0] em_hit_r;
  logic          [NUM_STAGES-1:0] em_miss_r;
  logic          [NUM_STAGES-1:0] tcm_hit_r;
  logic          [NUM_STAGES-1:0] tcm_miss_r;
  ecc_event_t    [  NUM_RAMS-1:0] ecc_r;
  logic          [  NUM_RAMS-1:0] ecc_corrected;
  logic          [  NUM_RAMS-1:0] ecc_uncorrected;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      events_r   <= '0;
      em_hit_r   <= '0;
      em_miss_r  <= '0;
      tcm_hit_r  <= '0;
      tcm_miss_r <= '0;
      ecc_r      <= '0;
    end else begin
      events_r   <= i_events;
      em_hit_r   <= i_em_hit;
      em_miss_r  <= i_em_miss;
      tcm_hit_r  <= i_tcm_hit;
      tcm_miss_r <= i_tcm_miss;
      ecc_r      <= i_ecc;
    end
  end

  always_comb begin
    for (int r = 0; r < NUM_RAMS; r++) begin
      ecc_corrected[r]   = ecc_r[r].corrected;
      ecc_uncorrected[r] = ecc_r[r].uncorrected;
    end
  end

  // ===========================================================================
  // AXI4-Lite slave
  // ===========================================================================
  rb_req_t rb_req;
  rb_req_t local_req_r;
  rb_rsp_t rsp_global;
  rb_rsp_t rsp_table;
  rb_rsp_t rsp_counters;
  rb_rsp_t rsp_ecc;
  rb_rsp_t local_rsp_r;
  rb_rsp_t rsp_all;

  assign o_rb_req = rb_req;

  // The local blocks see the request and give their answer through one
  // register each way, as the units do through mi_top. Every register then
  // takes a write in the same cycle, and a status bit that refuses an access
  // in a unit (switch_pending) is read on the same cycle as the unit uses it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      local_req_r <= '0;
      local_rsp_r <= '0;
    end else begin
      local_req_r <= rb_req;
      local_rsp_r <= rsp_global | rsp_table | rsp_counters | rsp_ecc;
    end
  end

  assign rsp_all = i_rb_rsp | local_rsp_r;

  mi_csr_axil u_axil (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_axil_awvalid(i_axil_awvalid),
      .o_axil_awready(o_axil_awready),
      .i_axil_awaddr (i_axil_awaddr),
      .i_axil_wvalid (i_axil_wvalid),
      .o_axil_wready (o_axil_wready),
      .i_axil_wdata  (i_axil_wdata),
      .i_axil_wstrb  (i_axil_wstrb),
      .o_axil_bvalid (o_axil_bvalid),
      .i_axil_bready (i_axil_bready),
      .o_axil_bresp  (o_axil_bresp),
      .i_axil_arvalid(i_axil_arvalid),
      .o_axil_arready(o_axil_arready),
      .i_axil_araddr (i_axil_araddr),
      .o_axil_rvalid (o_axil_rvalid),
      .i_axil_rready (i_axil_rready),
      .o_axil_rdata  (o_axil_rdata),
      .o_axil_rresp  (o_axil_rresp),
      .o_rb_req      (rb_req),
      .i_rb_rsp      (rsp_all)
  );

  // ===========================================================================
  // Global registers
  // ===========================================================================
  logic                                table_busy;
  logic                                bank_done;
  logic                                bank_request;
  logic                                counter_clear;
  logic         [SCRUB_INTERVAL_W-1:0] scrub_interval;
  global_ctrl_t                        ctrl;

  mi_csr_global u_global (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_rb_req         (local_req_r),
      .o_rb_rsp         (rsp_global),
      .i_events         (events_r),
      .i_ecc_corrected  (ecc_corrected),
      .i_ecc_uncorrected(ecc_uncorrected),
      .i_sweep_active   (o_sweep_active),
      .i_active_bank    (i_active_bank),
      .i_table_busy     (table_busy),
      .i_bank_done      (bank_done),
      .o_ctrl           (ctrl),
      .o_scrub_interval (scrub_interval),
      .o_counter_clear  (counter_clear),
      .o_bank_request   (bank_request),
      .o_switch_pending (o_switch_pending),
      .o_irq            (o_irq)
  );

  assign o_ctrl = ctrl;

  // ===========================================================================
  // Table commands, scrubber and maintenance port
  // ===========================================================================
  logic   cmd_request;
  maint_t cmd;
  logic   cmd_done;
  logic   scrub_request;
  maint_t scrub;
  logic   scrub_long;
  logic   scrub_taken;

  mi_csr_table u_table (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_rb_req     (local_req_r),
      .o_rb_rsp     (rsp_table),
      .o_cmd_request(cmd_request),
      .o_cmd        (cmd),
      .i_cmd_done   (cmd_done),
      .i_cmd_result (i_maint_result),
      .o_busy       (table_busy)
  );

  mi_csr_scrub u_scrub (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_enable      (ctrl.scrub_enable),
      .i_sweep_active(o_sweep_active),
      .i_interval    (scrub_interval),
      .i_taken       (scrub_taken),
      .o_request     (scrub_request),
      .o_scrub       (scrub),
      .o_long        (scrub_long)
  );

  mi_csr_maint u_maint (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_sweep_active (o_sweep_active),
      .i_cmd_request  (cmd_request),
      .i_cmd          (cmd),
      .i_bank_request (bank_request),
      .i_scrub_request(scrub_request),
      .i_scrub        (scrub),
      .i_scrub_long   (scrub_long),
      .o_scrub_taken  (scrub_taken),
      .o_maint_valid  (o_maint_valid),
      .o_maint        (o_maint),
      .o_maint_long   (o_maint_long),
      .i_maint_ready  (i_maint_ready),
      .i_maint_done   (i_maint_done),
      .i_return_op    (i_maint_result.op),
      .i_return_table (i_maint_result.table_id),
      .o_cmd_done     (cmd_done),
      .o_bank_done    (bank_done)
  );

  // ===========================================================================
  // Counters and error log
  // ===========================================================================
  mi_csr_counters u_counters (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_rb_req  (local_req_r),
      .o_rb_rsp  (rsp_counters),
      .i_events  (events_r),
      .i_em_hit  (em_hit_r),
      .i_em_miss (em_miss_r),
      .i_tcm_hit (tcm_hit_r),
      .i_tcm_miss(tcm_miss_r),
      .i_clear   (counter_clear)
  );

  mi_csr_ecc_log u_ecc_log (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_rb_req(local_req_r),
      .o_rb_rsp(rsp_ecc),
      .i_ecc   (ecc_r),
      .i_clear (counter_clear)
  );

  // ===========================================================================
  // Reset sweep
  // ===========================================================================
  mi_csr_sweep u_sweep (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .o_sweep_active(o_sweep_active),
      .o_sweep_addr  (o_sweep_addr)
  );

  // Protection bits carry nothing the block uses
  // verilator lint_off UNUSEDSIGNAL
  logic unused_prot;
  assign unused_prot = ^{i_axil_awprot, i_axil_arprot};
  // verilator lint_on UNUSEDSIGNAL

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_one_local_answer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {rsp_global.ack, rsp_table.ack, rsp_counters.ack, rsp_ecc.ack}
  ))
  else $error("mi_csr: two local blocks answered one request");

  a_local_not_shared :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_rb_rsp.ack && local_rsp_r.ack))
  else $error("mi_csr: a unit and a local block answered one request");

  a_local_answer_timed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) local_rsp_r.ack |-> $past(
      rb_req.valid, RB_LAT
  ))
  else $error("mi_csr: local answer not RB_LAT cycles after its request");

  a_unit_answer_timed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rb_rsp.ack |-> $past(
      rb_req.valid, RB_LAT
  ))
  else $error("mi_csr: unit answer not RB_LAT cycles after its request");

  a_no_maint_return_in_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_sweep_active |-> !i_maint_done)
  else $error("mi_csr: maintenance slot returned during the sweep");
`endif

endmodule
