// =============================================================================
// mi_csr_global.sv : global control, status and interrupt registers
// =============================================================================

module mi_csr_global
  import mi_pkg::*;
  import mi_csr_pkg::*;
(
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    input  rb_req_t                              i_rb_req,
    output rb_rsp_t                              o_rb_rsp,
    input  frame_events_t                        i_events,
    input  logic          [        NUM_RAMS-1:0] i_ecc_corrected,
    input  logic          [        NUM_RAMS-1:0] i_ecc_uncorrected,
    input  logic                                 i_sweep_active,
    input  logic                                 i_active_bank,
    input  logic                                 i_table_busy,
    input  logic                                 i_bank_done,
    output global_ctrl_t                         o_ctrl,
    output logic          [SCRUB_INTERVAL_W-1:0] o_scrub_interval,
    output logic                                 o_counter_clear,
    output logic                                 o_bank_request,
    output logic                                 o_switch_pending,
    output logic                                 o_irq
);

  // ===========================================================================
  // Address map
  // ===========================================================================
  localparam int NUM_REGS = 10;
  localparam int INDEX_W = $clog2(NUM_REGS);

  typedef enum logic [INDEX_W-1:0] {
    REG_ID             = INDEX_W'(0),
    REG_VERSION        = INDEX_W'(1),
    REG_CTRL           = INDEX_W'(2),
    REG_STATUS         = INDEX_W'(3),
    REG_IRQ_STATUS     = INDEX_W'(4),
    REG_IRQ_ENABLE     = INDEX_W'(5),
    REG_SCRUB_INTERVAL = INDEX_W'(6),
    REG_COUNTER_CLEAR  = INDEX_W'(7),
    REG_BANK_SWITCH    = INDEX_W'(8),
    REG_ECC_UNCORR     = INDEX_W'(9)
  } reg_e;

  localparam page_offset_t [NUM_REGS-1:0] REG_OFFSET = {
    GLB_ECC_UNCORR,
    GLB_BANK_SWITCH,
    GLB_COUNTER_CLEAR,
    GLB_SCRUB_INTERVAL,
    GLB_IRQ_ENABLE,
    GLB_IRQ_STATUS,
    GLB_STATUS,
    GLB_CTRL,
    GLB_VERSION,
    GLB_ID
  };

  localparam logic [NUM_REGS-1:0] READ_ONLY = (NUM_REGS'(1) << REG_ID)
      | (NUM_REGS'(1) << REG_VERSION) | (NUM_REGS'(1) << REG_STATUS);

  function automatic logic [NUM_REGS-1:0][RB_ADDR_W-1:0] reg_addrs();
    logic [NUM_REGS-1:0][RB_ADDR_W-1:0] addrs;
    for (int r = 0; r < NUM_REGS; r++) begin
      addrs[r] = {PAGE_GLOBAL, REG_OFFSET[r]};
    end
    return addrs;
  endfunction

  // ===========================================================================
  // State
  // ===========================================================================
  global_ctrl_t                        ctrl_r;
  logic         [           IRQ_W-1:0] irq_status_r;
  logic         [           IRQ_W-1:0] irq_enable_r;
  logic         [SCRUB_INTERVAL_W-1:0] scrub_interval_r;
  logic         [        NUM_RAMS-1:0] ecc_uncorr_r;
  logic                                switch_pending_r;
  logic                                irq_r;

  global_ctrl_t                        ctrl_nxt;
  logic         [           IRQ_W-1:0] irq_status_nxt;
  logic         [           IRQ_W-1:0] irq_enable_nxt;
  logic         [SCRUB_INTERVAL_W-1:0] scrub_interval_nxt;
  logic         [        NUM_RAMS-1:0] ecc_uncorr_nxt;
  logic                                switch_pending_nxt;

  logic         [           IRQ_W-1:0] irq_set;
  logic         [           IRQ_W-1:0] irq_clear;
  logic         [        NUM_RAMS-1:0] ecc_uncorr_clear;
  logic         [        RAM_REGS-1:0] ecc_uncorr_word;
  logic         [      AXI_DATA_W-1:0] status_word;
  logic         [         INDEX_W-1:0] request_reg;
  logic                                refuse;
  logic         [      AXI_DATA_W-1:0] read_data;
  logic                                write;
  logic         [         INDEX_W-1:0] write_reg;
  logic         [      AXI_DATA_W-1:0] write_data;
  logic                                counter_clear;
  logic                                bank_request;

  // ===========================================================================
  // Interrupt sources
  // ===========================================================================
  always_comb begin
    irq_set = '0;
    irq_set[IRQ_ECC_CORR] = |i_ecc_corrected;
    irq_set[IRQ_ECC_UNCORR] = |i_ecc_uncorrected;
    irq_set[IRQ_PARSE_ERR] = i_events.parse_err;
    irq_set[IRQ_TRUNCATED] = i_events.truncated;
    irq_set[IRQ_RPT_DROP]   = i_events.rpt_drop_token || i_events.rpt_drop_full
        || i_events.rpt_drop_off;
    irq_set[IRQ_RX_ERR]     = i_events.rx_sb_err || i_events.rx_runt || i_events.rx_giant
        || i_events.rx_bad_keep || i_events.rx_sof_abort;
  end

  always_comb begin
    status_word                        = '0;
    status_word[STATUS_SWEEP_BUSY]     = i_sweep_active;
    status_word[STATUS_ACTIVE_BANK]    = i_active_bank;
    status_word[STATUS_SWITCH_PENDING] = switch_pending_r;
    status_word[STATUS_TABLE_BUSY]     = i_table_busy;
  end

  // The flow-record bit moves from entry RAM_FW to bit 30, and the bits of
  // absent stages read as zero.
  always_comb begin
    ecc_uncorr_word             = '0;
    ecc_uncorr_word[RAM_FW-1:0] = ecc_uncorr_r[RAM_FW-1:0];
    ecc_uncorr_word[RAM_REG_FW] = ecc_uncorr_r[RAM_FW];
  end

  // ===========================================================================
  // Register bus
  // ===========================================================================
  // A second switch request while one is in flight is refused.
  mi_rb_slave #(
      .NUM_REGS(NUM_REGS),
      .ADDRS   (reg_addrs()),
      .WRITABLE(~READ_ONLY)
  ) u_slave (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_rb_req     (i_rb_req),
      .o_rb_rsp     (o_rb_rsp),
      .o_index      (request_reg),
      .o_word       (),
      .i_refuse     (refuse),
      .i_rdata      (read_data),
      .o_write      (write),
      .o_write_index(write_reg),
      .o_write_word (),
      .o_write_data (write_data)
  );

  assign refuse = i_rb_req.write && (reg_e'(request_reg) == REG_BANK_SWITCH)
      && i_rb_req.wdata[GLB_ACTION_BIT] && switch_pending_r;

  // ===========================================================================
  // Request cycle
  // ===========================================================================
  always_comb begin
    read_data = '0;
    case (reg_e'(request_reg))
      REG_ID: begin
        read_data = ID_VALUE;
      end
      REG_VERSION: begin
        read_data = VERSION_VALUE;
      end
      REG_CTRL: begin
        read_data[GCTRL_W-1:0] = ctrl_r;
      end
      REG_STATUS: begin
        read_data = status_word;
      end
      REG_IRQ_STATUS: begin
        read_data[IRQ_W-1:0] = irq_status_r;
      end
      REG_IRQ_ENABLE: begin
        read_data[IRQ_W-1:0] = irq_enable_r;
      end
      REG_SCRUB_INTERVAL: begin
        read_data[SCRUB_INTERVAL_W-1:0] = scrub_interval_r;
      end
      REG_ECC_UNCORR: begin
        read_data[RAM_REGS-1:0] = ecc_uncorr_word;
      end
      default: begin
      end
    endcase
  end

  // ===========================================================================
  // Response cycle
  // ===========================================================================
  // COUNTER_CLEAR and BANK_SWITCH act as pulses of the held write, so the
  // counters clear and the switch starts at the same edge as every other
  // write takes effect.
  assign counter_clear = write && (reg_e'(write_reg) == REG_COUNTER_CLEAR)
      && write_data[GLB_ACTION_BIT];
  assign bank_request = write && (reg_e'(write_reg) == REG_BANK_SWITCH)
      && write_data[GLB_ACTION_BIT];

  always_comb begin
    ctrl_nxt           = ctrl_r;
    irq_enable_nxt     = irq_enable_r;
    scrub_interval_nxt = scrub_interval_r;
    irq_clear          = '0;
    ecc_uncorr_clear   = '0;

    if (write) begin
      case (reg_e'(write_reg))
        REG_CTRL: begin
          ctrl_nxt = global_ctrl_t'(write_data[GCTRL_W-1:0]);
        end
        REG_IRQ_STATUS: begin
          irq_clear = write_data[IRQ_W-1:0];
        end
        REG_IRQ_ENABLE: begin
          irq_enable_nxt = write_data[IRQ_W-1:0];
        end
        REG_SCRUB_INTERVAL: begin
          scrub_interval_nxt = write_data[SCRUB_INTERVAL_W-1:0];
        end
        REG_ECC_UNCORR: begin
          ecc_uncorr_clear[RAM_FW-1:0] = write_data[RAM_FW-1:0];
          ecc_uncorr_clear[RAM_FW]     = write_data[RAM_REG_FW];
        end
        default: begin
        end
      endcase
    end

    // an event in the cycle of a clear stays set
    irq_status_nxt     = (irq_status_r & ~irq_clear) | irq_set;
    ecc_uncorr_nxt     = (ecc_uncorr_r & ~ecc_uncorr_clear) | i_ecc_uncorrected;
    switch_pending_nxt = bank_request || (switch_pending_r && !i_bank_done);
  end

  // ===========================================================================
  // Registers
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctrl_r           <= '0;
      irq_status_r     <= '0;
      irq_enable_r     <= '0;
      scrub_interval_r <= SCRUB_INTERVAL_RESET;
      ecc_uncorr_r     <= '0;
      switch_pending_r <= 1'b0;
      irq_r            <= 1'b0;
    end else begin
      ctrl_r           <= ctrl_nxt;
      irq_status_r     <= irq_status_nxt;
      irq_enable_r     <= irq_enable_nxt;
      scrub_interval_r <= scrub_interval_nxt;
      ecc_uncorr_r     <= ecc_uncorr_nxt;
      switch_pending_r <= switch_pending_nxt;
      irq_r            <= |(irq_status_r & irq_enable_r);
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  assign o_ctrl           = ctrl_r;
  assign o_scrub_interval = scrub_interval_r;
  assign o_counter_clear  = counter_clear;
  assign o_bank_request   = bank_request;
  assign o_switch_pending = switch_pending_r;
  assign o_irq            = irq_r;

  // Only error events raise interrupts, and no field uses the top data bits
  // verilator lint_off UNUSEDSIGNAL
  logic unused_inputs;
  assign unused_inputs = ^{i_events, write_data};
  // verilator lint_on UNUSEDSIGNAL

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_bank_done_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_bank_done |-> switch_pending_r && !bank_request)
  else $error("mi_csr_global: bank switch done with none pending");

  a_flow_uncorr_bit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_ecc_uncorrected[RAM_FW] |=> ecc_uncorr_word[RAM_REG_FW])
  else $error("mi_csr_global: flow-record error not in ECC_UNCORR bit 30");

  a_one_bank_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bank_request |-> !switch_pending_r)
  else $error("mi_csr_global: bank switch requested while one is pending");

  a_irq_follows_status :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) |-> o_irq == $past(
      |(irq_status_r & irq_enable_r)
  ))
  else $error("mi_csr_global: o_irq does not follow status and enable");

  // Requests are RB_LAT + 1 cycles apart, so a held write lands before the
  // next request is answered.
  a_write_lands_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    write |-> !i_rb_req.valid)
  else $error("mi_csr_global: request in the response cycle of a write");
`endif

endmodule
