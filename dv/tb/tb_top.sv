// ============================================================================
// tb_top.sv : top-level testbench of mi_top
// ============================================================================

module tb_top;

  import tb_pkg::*;

  localparam int CLOCK_HALF_PS = 1389;

  // ==========================================================================
  // Signals
  // ==========================================================================

  logic                   clk;
  logic                   i_rst_n = 1'b0;
  logic   [         63:0] i_time_ns = '0;

  logic                   i_s_tvalid = 1'b0;
  logic                   o_s_tready;
  logic   [ BUS_BITS-1:0] i_s_tdata = '0;
  logic   [BUS_BYTES-1:0] i_s_tkeep = '0;
  logic                   i_s_tlast = 1'b0;
  logic                   i_s_sof = 1'b0;
  logic   [         15:0] i_s_ig_port = '0;
  logic   [         15:0] i_s_eg_port = '0;
  logic   [          5:0] i_s_qid = '0;
  logic   [         20:0] i_s_enq_depth = '0;
  logic   [         20:0] i_s_deq_depth = '0;
  logic   [         47:0] i_s_ig_ts = '0;
  logic                   i_s_err = 1'b0;

  logic                   o_m_tvalid;
  logic                   i_m_tready = 1'b0;
  logic   [ BUS_BITS-1:0] o_m_tdata;
  logic   [BUS_BYTES-1:0] o_m_tkeep;
  logic                   o_m_tlast;
  logic                   o_m_sof;
  logic   [         15:0] o_m_eg_port;
  logic   [          5:0] o_m_qid;
  logic                   o_m_err;

  logic                   o_r_tvalid;
  logic                   i_r_tready = 1'b0;
  logic   [ BUS_BITS-1:0] o_r_tdata;
  logic   [BUS_BYTES-1:0] o_r_tkeep;
  logic                   o_r_tlast;
  logic                   o_r_sof;
  logic   [          1:0] o_r_collector;

  logic                   i_axil_awvalid = 1'b0;
  logic                   o_axil_awready;
  logic   [         15:0] i_axil_awaddr = '0;
  logic                   i_axil_wvalid = 1'b0;
  logic                   o_axil_wready;
  logic   [         31:0] i_axil_wdata = '0;
  logic   [          3:0] i_axil_wstrb = '0;
  logic                   o_axil_bvalid;
  logic                   i_axil_bready = 1'b0;
  logic   [          1:0] o_axil_bresp;
  logic                   i_axil_arvalid = 1'b0;
  logic                   o_axil_arready;
  logic   [         15:0] i_axil_araddr = '0;
  logic                   o_axil_rvalid;
  logic                   i_axil_rready = 1'b0;
  logic   [         31:0] o_axil_rdata;
  logic   [          1:0] o_axil_rresp;
  logic                   o_irq;

  tb_env                  env;
  tb_test                 test;

  // ==========================================================================
  // Block under test
  // ==========================================================================

  mi_top u_dut (
      .i_clk         (clk),
      .i_rst_n       (i_rst_n),
      .i_time_ns     (i_time_ns),
      .i_s_tvalid    (i_s_tvalid),
      .o_s_tready    (o_s_tready),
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
      .o_m_tvalid    (o_m_tvalid),
      .i_m_tready    (i_m_tready),
      .o_m_tdata     (o_m_tdata),
      .o_m_tkeep     (o_m_tkeep),
      .o_m_tlast     (o_m_tlast),
      .o_m_sof       (o_m_sof),
      .o_m_eg_port   (o_m_eg_port),
      .o_m_qid       (o_m_qid),
      .o_m_err       (o_m_err),
      .o_r_tvalid    (o_r_tvalid),
      .i_r_tready    (i_r_tready),
      .o_r_tdata     (o_r_tdata),
      .o_r_tkeep     (o_r_tkeep),
      .o_r_tlast     (o_r_tlast),
      .o_r_sof       (o_r_sof),
      .o_r_collector (o_r_collector),
      .i_axil_awvalid(i_axil_awvalid),
      .o_axil_awready(o_axil_awready),
      .i_axil_awaddr (i_axil_awaddr),
      .i_axil_awprot (3'b000),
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
      .i_axil_arprot (3'b000),
      .o_axil_rvalid (o_axil_rvalid),
      .i_axil_rready (i_axil_rready),
      .o_axil_rdata  (o_axil_rdata),
      .o_axil_rresp  (o_axil_rresp),
      .o_irq         (o_irq)
  );

  // ==========================================================================
  // Clock
  // ==========================================================================

  initial begin
    clk = 1'b0;
    forever #(CLOCK_HALF_PS) clk = ~clk;
  end

  // ==========================================================================
  // Cycle loop
  // ==========================================================================

  logic prev_rst_n = 1'b1;

  always @(posedge clk) begin
    if (env != null) begin
      check_reset_outputs();
      env.cover_points.step(env, cycle, i_rst_n, o_m_tvalid, i_m_tready, o_r_tvalid, i_r_tready,
                            o_axil_bvalid, i_axil_bready, i_axil_arvalid, o_axil_arready,
                            i_axil_araddr, o_axil_rvalid, i_axil_rready, o_axil_rdata,
                            o_axil_rresp);
      env.drive_reset();
      step_gate();

      env.tm.step(cycle, i_rst_n, o_s_tready);
      env.mac.step(cycle, i_rst_n, o_m_tvalid, o_m_tdata, o_m_tkeep, o_m_tlast, o_m_sof, {
                   7'b0, o_m_err, 2'b0, o_m_qid, o_m_eg_port});
      env.col.step(cycle, i_rst_n, o_r_tvalid, o_r_tdata, o_r_tkeep, o_r_tlast, o_r_sof, {
                   4'b0, o_r_collector, 26'b0});
      env.axil.step(cycle, i_rst_n, env.rst_n_next, o_axil_awready, o_axil_wready, o_axil_bvalid,
                    o_axil_bresp, o_axil_arready, o_axil_rvalid, o_axil_rdata, o_axil_rresp);
      env.step(cycle, i_rst_n, o_s_tready, i_time_ns);
      irq_level   = o_irq;
      input_ready = o_s_tready;
      prev_rst_n  = i_rst_n;

      // Inputs of the next cycle
      i_rst_n        <= env.rst_n_next;
      i_time_ns      <= env.time_next;
      i_s_tvalid     <= env.tm.valid;
      i_s_tdata      <= env.tm.data;
      i_s_tkeep      <= env.tm.keep;
      i_s_tlast      <= env.tm.last;
      i_s_sof        <= env.tm.sof;
      i_s_ig_port    <= env.tm.ig_port;
      i_s_eg_port    <= env.tm.eg_port;
      i_s_qid        <= env.tm.qid;
      i_s_enq_depth  <= env.tm.enq_depth;
      i_s_deq_depth  <= env.tm.deq_depth;
      i_s_ig_ts      <= env.tm.ig_ts;
      i_s_err        <= env.tm.sb_err;
      i_m_tready     <= env.mac.ready;
      i_r_tready     <= env.col.ready;
      i_axil_awvalid <= env.axil.awvalid;
      i_axil_awaddr  <= env.axil.awaddr;
      i_axil_wvalid  <= env.axil.wvalid;
      i_axil_wdata   <= env.axil.wdata;
      i_axil_wstrb   <= env.axil.wstrb;
      i_axil_bready  <= env.axil.bready;
      i_axil_arvalid <= env.axil.arvalid;
      i_axil_araddr  <= env.axil.araddr;
      i_axil_rready  <= env.axil.rready;
    end
    cycle = cycle + 1;
    ->tick;
  end

  // Outputs come from registers, so they are idle from the cycle after a
  // reset edge on.
  function automatic void check_reset_outputs();
    if (prev_rst_n) begin
      return;
    end
    if (o_s_tready || o_axil_awready || o_axil_wready || o_axil_arready || o_m_tvalid ||
        o_r_tvalid || o_axil_bvalid || o_axil_rvalid || o_irq) begin
      if (!i_rst_n) begin
        tb_error("an output is active after a reset edge while reset is held");
      end
    end
    if (o_m_tvalid || o_r_tvalid || o_axil_bvalid || o_axil_rvalid || o_irq) begin
      tb_error("a valid or the interrupt is active in the cycle after reset");
    end
  endfunction

  function automatic void step_gate();
    bit open   [PORTS];
    bit partner[PORTS];
    open    = '{
        o_s_tready,
        o_axil_awready,
        o_axil_wready,
        o_axil_arready,
        o_axil_bvalid,
        o_axil_rvalid,
        o_m_tvalid,
        o_r_tvalid,
        o_irq
    };
    partner = '{
        i_s_tvalid,
        i_axil_awvalid,
        i_axil_wvalid,
        i_axil_arvalid,
        i_axil_bready,
        i_axil_rready,
        i_m_tready,
        i_r_tready,
        1'b0
    };
    env.gate.step(cycle, i_rst_n, open, partner);
  endfunction

`ifndef MI_REDUCED
  `include "tb_ecc_paths.svh"
  `include "tb_ecc_apply.svh"
  `include "tb_fill_paths.svh"
`elsif TB_RAM_PATHS_REDUCED
  `include "tb_ecc_reduced.svh"
  `include "tb_ecc_apply.svh"
  `include "tb_fill_paths.svh"
`else
  `include "tb_ecc_none.svh"
`endif

  // ==========================================================================
  // Test program
  // ==========================================================================

  initial begin
    string name;
    int    seed;
    if (!$value$plusargs("TEST=%s", name)) begin
      name = "smoke";
    end
    if (!$value$plusargs("SEED=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    mi_model_check_sizes();
    env  = new();
    test = new(env, name, seed);
    env.request_reset(16);
    test.run();
    if (stop_request || error_count > 0) begin
      $display("TEST FAILED test=%s errors=%0d", name, error_count);
      $fatal(1, "test failed");
    end
    $display("TEST PASSED");
    $finish;
  end

  // Errors past the limit, the watchdog and the budget end the test here
  always @(posedge clk) begin
    if (stop_request) begin
      #1;
      $display("TEST STOPPED errors=%0d", error_count);
      $fatal(1, "test stopped");
    end
  end

endmodule
