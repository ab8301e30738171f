// =============================================================================
// tb_gate_compare_csr.sv : mi_csr netlist against RTL, random inputs
// =============================================================================

`timescale 1ns / 1ps

// Both copies take the same inputs, which change at the falling edge, so no
// input meets a rising edge. Every output is compared before the inputs
// change. AXI4-Lite handshakes are not kept, because both copies must agree
// on any input sequence.
module tb_gate_compare_csr;
  import mi_pkg::*;
  import mi_csr_pkg::*;

  localparam int CYCLES_DEFAULT = 200_000;
  localparam int RESET_CYCLES = 4;
  localparam int ERROR_LIMIT = 20;
  localparam int RESET_ODDS = 40_000;
  localparam int RANDOM_WORDS = ($bits(maint_t) + 31) / 32;

  // ===========================================================================
  // Inputs
  // ===========================================================================
  logic                           clk;
  logic                           rst_n;
  logic                           awvalid;
  logic          [ RB_ADDR_W-1:0] awaddr;
  logic          [AXI_PROT_W-1:0] awprot;
  logic                           wvalid;
  logic          [AXI_DATA_W-1:0] wdata;
  logic          [AXI_STRB_W-1:0] wstrb;
  logic                           bready;
  logic                           arvalid;
  logic          [ RB_ADDR_W-1:0] araddr;
  logic          [AXI_PROT_W-1:0] arprot;
  logic                           rready;
  rb_rsp_t                        rb_rsp;
  logic                           maint_ready;
  logic                           maint_done;
  maint_t                         maint_result;
  logic                           active_bank;
  frame_events_t                  events;
  logic          [NUM_STAGES-1:0] em_hit;
  logic          [NUM_STAGES-1:0] em_miss;
  logic          [NUM_STAGES-1:0] tcm_hit;
  logic          [NUM_STAGES-1:0] tcm_miss;
  ecc_event_t    [  NUM_RAMS-1:0] ecc;

  // ===========================================================================
  // Outputs of both copies
  // ===========================================================================
  typedef struct packed {
    logic                    awready;
    logic                    wready;
    logic                    bvalid;
    logic [AXI_RESP_W-1:0]   bresp;
    logic                    arready;
    logic                    rvalid;
    logic [AXI_DATA_W-1:0]   rdata;
    logic [AXI_RESP_W-1:0]   rresp;
    rb_req_t                 rb_req;
    logic                    sweep_active;
    logic [SWEEP_ADDR_W-1:0] sweep_addr;
    logic                    maint_valid;
    maint_t                  maint;
    logic                    maint_long;
    logic                    switch_pending;
    global_ctrl_t            ctrl;
    logic                    irq;
  } csr_out_t;

  csr_out_t rtl_out;
  csr_out_t gate_out;

  // ===========================================================================
  // Designs
  // ===========================================================================
  mi_csr u_rtl (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_axil_awvalid  (awvalid),
      .o_axil_awready  (rtl_out.awready),
      .i_axil_awaddr   (awaddr),
      .i_axil_awprot   (awprot),
      .i_axil_wvalid   (wvalid),
      .o_axil_wready   (rtl_out.wready),
      .i_axil_wdata    (wdata),
      .i_axil_wstrb    (wstrb),
      .o_axil_bvalid   (rtl_out.bvalid),
      .i_axil_bready   (bready),
      .o_axil_bresp    (rtl_out.bresp),
      .i_axil_arvalid  (arvalid),
      .o_axil_arready  (rtl_out.arready),
      .i_axil_araddr   (araddr),
      .i_axil_arprot   (arprot),
      .o_axil_rvalid   (rtl_out.rvalid),
      .i_axil_rready   (rready),
      .o_axil_rdata    (rtl_out.rdata),
      .o_axil_rresp    (rtl_out.rresp),
      .o_rb_req        (rtl_out.rb_req),
      .i_rb_rsp        (rb_rsp),
      .o_sweep_active  (rtl_out.sweep_active),
      .o_sweep_addr    (rtl_out.sweep_addr),
      .o_maint_valid   (rtl_out.maint_valid),
      .o_maint         (rtl_out.maint),
      .o_maint_long    (rtl_out.maint_long),
      .i_maint_ready   (maint_ready),
      .i_maint_done    (maint_done),
      .i_maint_result  (maint_result),
      .o_switch_pending(rtl_out.switch_pending),
      .i_active_bank   (active_bank),
      .i_events        (events),
      .i_em_hit        (em_hit),
      .i_em_miss       (em_miss),
      .i_tcm_hit       (tcm_hit),
      .i_tcm_miss      (tcm_miss),
      .i_ecc           (ecc),
      .o_ctrl          (rtl_out.ctrl),
      .o_irq           (rtl_out.irq)
  );

  mi_csr_netlist u_gate (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_axil_awvalid  (awvalid),
      .o_axil_awready  (gate_out.awready),
      .i_axil_awaddr   (awaddr),
      .i_axil_awprot   (awprot),
      .i_axil_wvalid   (wvalid),
      .o_axil_wready   (gate_out.wready),
      .i_axil_wdata    (wdata),
      .i_axil_wstrb    (wstrb),
      .o_axil_bvalid   (gate_out.bvalid),
      .i_axil_bready   (bready),
      .o_axil_bresp    (gate_out.bresp),
      .i_axil_arvalid  (arvalid),
      .o_axil_arready  (gate_out.arready),
      .i_axil_araddr   (araddr),
      .i_axil_arprot   (arprot),
      .o_axil_rvalid   (gate_out.rvalid),
      .i_axil_rready   (rready),
      .o_axil_rdata    (gate_out.rdata),
      .o_axil_rresp    (gate_out.rresp),
      .o_rb_req        (gate_out.rb_req),
      .i_rb_rsp        (rb_rsp),
      .o_sweep_active  (gate_out.sweep_active),
      .o_sweep_addr    (gate_out.sweep_addr),
      .o_maint_valid   (gate_out.maint_valid),
      .o_maint         (gate_out.maint),
      .o_maint_long    (gate_out.maint_long),
      .i_maint_ready   (maint_ready),
      .i_maint_done    (maint_done),
      .i_maint_result  (maint_result),
      .o_switch_pending(gate_out.switch_pending),
      .i_active_bank   (active_bank),
      .i_events        (events),
      .i_em_hit        (em_hit),
      .i_em_miss       (em_miss),
      .i_tcm_hit       (tcm_hit),
      .i_tcm_miss      (tcm_miss),
      .i_ecc           (ecc),
      .o_ctrl          (gate_out.ctrl),
      .o_irq           (gate_out.irq)
  );

  // ===========================================================================
  // Stimulus
  // ===========================================================================
  // Addresses fall mostly on the blocks that mi_csr decodes itself
  function automatic logic [RB_ADDR_W-1:0] random_address();
    logic [RB_ADDR_W-1:0] base;
    int                   pick;
    pick = $urandom_range(7);
    case (pick)
      0, 1:    base = RB_GLOBAL;
      2, 3:    base = RB_TABLE;
      4:       base = RB_COUNTERS;
      5:       base = RB_ECC;
      6:       base = RB_RX;
      default: base = RB_ADDR_W'($urandom);
    endcase
    return base + RB_ADDR_W'({$urandom_range(63), $urandom_range(15) == 0 ? 2'($urandom) : 2'b00});
  endfunction

  function automatic logic chance(input int percent);
    return $urandom_range(99) < percent;
  endfunction

  task automatic drive_inputs();
    logic [RANDOM_WORDS*32-1:0] bits;
    for (int k = 0; k < RANDOM_WORDS; k++) bits[k*32+:32] = $urandom;
    awvalid      <= chance(30);
    awaddr       <= random_address();
    awprot       <= 3'($urandom);
    wvalid       <= chance(30);
    wdata        <= chance(50) ? $urandom : $urandom_range(3);
    wstrb        <= chance(90) ? 4'hF : 4'($urandom);
    bready       <= chance(70);
    arvalid      <= chance(30);
    araddr       <= random_address();
    arprot       <= 3'($urandom);
    rready       <= chance(70);
    rb_rsp       <= '{ack: chance(60), err: chance(10), rdata: $urandom};
    maint_ready  <= chance(60);
    maint_done   <= chance(5);
    maint_result <= bits[$bits(maint_t)-1:0];
    active_bank  <= chance(2) ? !active_bank : active_bank;
    events       <= chance(20) ? $bits(frame_events_t)'($urandom) : '0;
    em_hit       <= NUM_STAGES'($urandom);
    em_miss      <= NUM_STAGES'($urandom);
    tcm_hit      <= NUM_STAGES'($urandom);
    tcm_miss     <= NUM_STAGES'($urandom);
    for (int r = 0; r < NUM_RAMS; r++) begin
      ecc[r] <= chance(2) ? $bits(ecc_event_t)'({$urandom, $urandom}) : '0;
    end
  endtask

  // ===========================================================================
  // Run
  // ===========================================================================
  initial begin
    clk = 1'b0;
    forever #1.389 clk = ~clk;
  end

  initial begin
    int     cycles;
    int     errors;
    int     reset_left;
    longint compared;
    longint requests;
    longint reads_ok;
    longint writes_ok;
    longint slots;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = CYCLES_DEFAULT;
    errors      = 0;
    compared    = 0;
    requests    = 0;
    reads_ok    = 0;
    writes_ok   = 0;
    slots       = 0;
    reset_left  = RESET_CYCLES;
    rst_n       = 1'b0;
    active_bank = 1'b0;
    drive_inputs();

    for (int cycle = 0; cycle < cycles; cycle++) begin
      @(negedge clk);

      // Both copies leave reset from their own random state, so comparison
      // starts with the first reset.
      if (reset_left == 0) begin
        compared++;
        if (rtl_out !== gate_out) begin
          errors++;
          if (errors <= ERROR_LIMIT) begin
            $display("ERROR cycle %0d: outputs differ", cycle);
            $display("  rtl  %h", rtl_out);
            $display("  gate %h", gate_out);
            $display("  diff %h", rtl_out ^ gate_out);
          end
        end
        requests += longint'(rtl_out.rb_req.valid);
        reads_ok += longint'(rtl_out.rvalid && rready && rtl_out.rresp == RESP_OKAY);
        writes_ok += longint'(rtl_out.bvalid && bready && rtl_out.bresp == RESP_OKAY);
        slots += longint'(rtl_out.maint_valid && maint_ready);
      end

      if (reset_left > 0) reset_left--;
      // Resets are rare, because maintenance slots wait for the reset sweep
      if (reset_left == 0 && $urandom_range(RESET_ODDS - 1) == 0) reset_left = RESET_CYCLES;
      rst_n <= (reset_left == 0);
      drive_inputs();
    end

    $display("compared %0d cycles, %0d with differences", compared, errors);
    $display("register-bus requests %0d, reads OKAY %0d, writes OKAY %0d, maintenance slots %0d",
             requests, reads_ok, writes_ok, slots);

    // A run that never reached the registers proves nothing
    if (errors == 0 && reads_ok > 0 && writes_ok > 0 && slots > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
