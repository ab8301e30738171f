// =============================================================================
// tb_gate_reset.sv : netlist reset check from unknown state
// =============================================================================

`timescale 1ns / 1ps

module tb_gate_reset;
  import mi_pkg::*;

  localparam realtime HALF_PERIOD = 1.389;
  localparam int RESET_CYCLES = 4;
  localparam int CHECK_CYCLES = 200;

  logic i_clk;
  logic i_rst_n;
  logic control_known;
  int   errors;
  int   enable_errors;
  int   edge_count;
  int   last_unknown_edge;

  // ===========================================================================
  // Design under test
  // ===========================================================================
  // Every input but the clock and reset is held at zero. The flops and macro
  // outputs start at X, as Icarus leaves them.
`ifdef MI_GATE_MI_CSR
  rb_req_t             o_rb_req;
  maint_t              o_maint;
  global_ctrl_t        o_ctrl;
  logic                o_axil_awready;
  logic                o_axil_wready;
  logic                o_axil_bvalid;
  logic         [ 1:0] o_axil_bresp;
  logic                o_axil_arready;
  logic                o_axil_rvalid;
  logic         [ 1:0] o_axil_rresp;
  logic                o_sweep_active;
  logic                o_maint_valid;
  logic                o_maint_long;
  logic                o_switch_pending;
  logic                o_irq;
  logic         [13:0] control_flags;
  logic         [ 3:0] qualified_known;

  mi_csr u_dut (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_axil_awvalid  (1'b0),
      .o_axil_awready  (o_axil_awready),
      .i_axil_awaddr   ('0),
      .i_axil_awprot   ('0),
      .i_axil_wvalid   (1'b0),
      .o_axil_wready   (o_axil_wready),
      .i_axil_wdata    ('0),
      .i_axil_wstrb    ('0),
      .o_axil_bvalid   (o_axil_bvalid),
      .i_axil_bready   (1'b0),
      .o_axil_bresp    (o_axil_bresp),
      .i_axil_arvalid  (1'b0),
      .o_axil_arready  (o_axil_arready),
      .i_axil_araddr   ('0),
      .i_axil_arprot   ('0),
      .o_axil_rvalid   (o_axil_rvalid),
      .i_axil_rready   (1'b0),
      .o_axil_rdata    (),
      .o_axil_rresp    (o_axil_rresp),
      .o_rb_req        (o_rb_req),
      .i_rb_rsp        ('0),
      .o_sweep_active  (o_sweep_active),
      .o_sweep_addr    (),
      .o_maint_valid   (o_maint_valid),
      .o_maint         (o_maint),
      .o_maint_long    (o_maint_long),
      .i_maint_ready   (1'b0),
      .i_maint_done    (1'b0),
      .i_maint_result  ('0),
      .o_switch_pending(o_switch_pending),
      .i_active_bank   (1'b0),
      .i_events        ('0),
      .i_em_hit        ('0),
      .i_em_miss       ('0),
      .i_tcm_hit       ('0),
      .i_tcm_miss      ('0),
      .i_ecc           ('0),
      .o_ctrl          (o_ctrl),
      .o_irq           (o_irq)
  );

  assign control_flags = {
    o_axil_awready,
    o_axil_wready,
    o_axil_bvalid,
    o_axil_arready,
    o_axil_rvalid,
    o_rb_req.valid,
    o_sweep_active,
    o_maint_valid,
    o_maint_long,
    o_switch_pending,
    o_irq,
    o_ctrl
  };

  // Responses and maintenance fields count only with their valid
  assign qualified_known[0] = !o_axil_bvalid || !$isunknown(o_axil_bresp);
  assign qualified_known[1] = !o_axil_rvalid || !$isunknown(o_axil_rresp);
  assign qualified_known[2] = !o_rb_req.valid || !$isunknown(o_rb_req.write);
  assign qualified_known[3] = !o_maint_valid || !$isunknown({o_maint.op, o_maint.done});
  assign control_known = !$isunknown(control_flags) && (&qualified_known === 1'b1);

`elsif MI_GATE_MI_TMD
  hp_slot_t                                  o_slot;
  tel_result_t                               o_tel;
  rb_rsp_t                                   o_rb_rsp;
  frame_events_t                             o_events;
  logic          [            NUM_LPORTS-1:0] o_sink_ports;
  logic          [$bits(frame_events_t)+16:0] control_flags;
  logic                                      maint_known;

  mi_tmd u_dut (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_time_ns ('0),
      .i_slot    ('0),
      .o_slot    (o_slot),
      .o_tel     (o_tel),
      .i_rb_req  ('0),
      .o_rb_rsp  (o_rb_rsp),
      .o_node_id (),
      .o_sink_ports(o_sink_ports),
      .i_tx_beat (1'b0),
      .i_tx_lport('0),
      .i_tx_bytes('0),
      .o_events  (o_events)
  );

  assign control_flags = {
    o_slot.kind,
    o_tel.insert,
    o_tel.tel_edit,
    o_tel.report,
    o_tel.sink,
    o_tel.sink_err,
    o_sink_ports,
    o_rb_rsp.ack,
    o_rb_rsp.err,
    o_events
  };

  // Maintenance fields count only in a maintenance slot
  assign maint_known = (o_slot.kind != SLOT_MAINT) || !$isunknown(
      {o_slot.body.maint.req.op, o_slot.body.maint.req.done}
  );
  assign control_known = !$isunknown(control_flags) && (maint_known === 1'b1);

`elsif MI_GATE_MI_TOP
  logic              o_s_tready;
  logic              o_m_tvalid;
  logic [KEEP_W-1:0] o_m_tkeep;
  logic              o_m_tlast;
  logic              o_m_sof;
  logic              o_m_err;
  logic              o_r_tvalid;
  logic [KEEP_W-1:0] o_r_tkeep;
  logic              o_r_tlast;
  logic              o_r_sof;
  logic [       1:0] o_r_collector;
  logic              o_axil_awready;
  logic              o_axil_wready;
  logic              o_axil_bvalid;
  logic [       1:0] o_axil_bresp;
  logic              o_axil_arready;
  logic              o_axil_rvalid;
  logic [       1:0] o_axil_rresp;
  logic              o_irq;
  logic [       8:0] control_flags;
  logic [       3:0] qualified_known;

  mi_top u_dut (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_time_ns     ('0),
      .i_s_tvalid    (1'b0),
      .o_s_tready    (o_s_tready),
      .i_s_tdata     ('0),
      .i_s_tkeep     ('0),
      .i_s_tlast     (1'b0),
      .i_s_sof       (1'b0),
      .i_s_ig_port   ('0),
      .i_s_eg_port   ('0),
      .i_s_qid       ('0),
      .i_s_enq_depth ('0),
      .i_s_deq_depth ('0),
      .i_s_ig_ts     ('0),
      .i_s_err       (1'b0),
      .o_m_tvalid    (o_m_tvalid),
      .i_m_tready    (1'b0),
      .o_m_tdata     (),
      .o_m_tkeep     (o_m_tkeep),
      .o_m_tlast     (o_m_tlast),
      .o_m_sof       (o_m_sof),
      .o_m_eg_port   (),
      .o_m_qid       (),
      .o_m_err       (o_m_err),
      .o_r_tvalid    (o_r_tvalid),
      .i_r_tready    (1'b0),
      .o_r_tdata     (),
      .o_r_tkeep     (o_r_tkeep),
      .o_r_tlast     (o_r_tlast),
      .o_r_sof       (o_r_sof),
      .o_r_collector (o_r_collector),
      .i_axil_awvalid(1'b0),
      .o_axil_awready(o_axil_awready),
      .i_axil_awaddr ('0),
      .i_axil_awprot ('0),
      .i_axil_wvalid (1'b0),
      .o_axil_wready (o_axil_wready),
      .i_axil_wdata  ('0),
      .i_axil_wstrb  ('0),
      .o_axil_bvalid (o_axil_bvalid),
      .i_axil_bready (1'b0),
      .o_axil_bresp  (o_axil_bresp),
      .i_axil_arvalid(1'b0),
      .o_axil_arready(o_axil_arready),
      .i_axil_araddr ('0),
      .i_axil_arprot ('0),
      .o_axil_rvalid (o_axil_rvalid),
      .i_axil_rready (1'b0),
      .o_axil_rdata  (),
      .o_axil_rresp  (o_axil_rresp),
      .o_irq         (o_irq)
  );

  assign control_flags = {
    o_s_tready,
    o_m_tvalid,
    o_r_tvalid,
    o_axil_awready,
    o_axil_wready,
    o_axil_bvalid,
    o_axil_arready,
    o_axil_rvalid,
    o_irq
  };

  // Stream and response fields count only with their valid
  assign qualified_known[0] = !o_m_tvalid || !$isunknown({o_m_tkeep, o_m_tlast, o_m_sof, o_m_err});
  assign qualified_known[1] = !o_r_tvalid || !$isunknown(
      {o_r_tkeep, o_r_tlast, o_r_sof, o_r_collector}
  );
  assign qualified_known[2] = !o_axil_bvalid || !$isunknown(o_axil_bresp);
  assign qualified_known[3] = !o_axil_rvalid || !$isunknown(o_axil_rresp);
  assign control_known = !$isunknown(control_flags) && (&qualified_known === 1'b1);

  // Macro enables. The units take the reset RST_LAT edges after the block,
  // so the enables of their macros are known from edge RST_LAT + 1 on, and
  // an enable that is still unknown at that edge would let a macro access an
  // unknown address in the first reset cycle of its unit.
  import mi_macro_model_pkg::unknown_enable_edges;

  int unknown_seen;

  initial begin
    edge_count        = 0;
    last_unknown_edge = 0;
    unknown_seen      = 0;
    enable_errors     = 0;
    forever begin
      @(posedge i_clk);
      edge_count++;
      if (unknown_enable_edges != unknown_seen) begin
        unknown_seen      = unknown_enable_edges;
        last_unknown_edge = edge_count;
        if (edge_count > RST_LAT) begin
          enable_errors++;
        end
      end
    end
  end

`else
  assign control_known = 1'b0;
  initial $fatal(1, "no design selected, define MI_GATE_<design>");
`endif

  // ===========================================================================
  // Clock
  // ===========================================================================
  initial begin
    i_clk = 1'b0;
    forever #(HALF_PERIOD) i_clk = ~i_clk;
  end

  // ===========================================================================
  // Reset and check
  // ===========================================================================
  // Outputs are sampled at each falling edge from the first rising edge with
  // the reset low, through the reset and for CHECK_CYCLES after it.
  initial begin
    errors  = 0;
    i_rst_n = 1'b0;
    @(posedge i_clk);

    for (int cycle = 1; cycle < RESET_CYCLES + CHECK_CYCLES; cycle++) begin
      @(negedge i_clk);
      if (control_known !== 1'b1) begin
        errors++;
        if (errors <= 10) begin
          $display("ERROR: a control output is unknown %0s reset, cycle %0d",
                   i_rst_n ? "after" : "during", cycle);
        end
      end
      if (cycle == RESET_CYCLES) begin
        i_rst_n = 1'b1;
      end
    end

`ifdef MI_GATE_MI_TOP
    $display("macro enables: %0d unknown in all, the last at edge %0d, the units see reset from edge %0d",
             unknown_enable_edges, last_unknown_edge, RST_LAT + 1);
    if (enable_errors > 0) begin
      $display("ERROR: a macro enable is unknown at or after edge %0d", RST_LAT + 1);
      errors += enable_errors;
    end
`endif
    if (errors == 0) begin
      $display("PASS: control outputs known from the first reset edge on");
    end else begin
      $display("FAIL: %0d cycles with an unknown control output or macro enable", errors);
    end
    $finish;
  end

endmodule
