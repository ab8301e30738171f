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
  // State
  // ===========================================================================
  global_ctrl_t                        ctrl_r;
  logic         [           IRQ_W-1:0] irq_status_r;
  logic         [           IRQ_W-1:0] irq_enable_r;
  logic         [SCRUB_INTERVAL_W-1:0] scrub_interval_r;
  logic         [        NUM_RAMS-1:0] ecc_uncorr_r;
  logic                                switch_pending_r;
  logic                                counter_clear_r;
  logic                                bank_request_r;
  logic                                held_write_r;
  page_offset_t                        held_offset_r;
  logic         [      AXI_DATA_W-1:0] held_data_r;
  logic                                irq_r;
  rb_rsp_t                             rsp_r;

  global_ctrl_t                        ctrl_nxt;
  logic         [           IRQ_W-1:0] irq_status_nxt;
  logic         [           IRQ_W-1:0] irq_enable_nxt;
  logic         [SCRUB_INTERVAL_W-1:0] scrub_interval_nxt;
  logic         [        NUM_RAMS-1:0] ecc_uncorr_nxt;
  logic                                switch_pending_nxt;
  logic                                counter_clear_nxt;
  logic                                bank_request_nxt;
  logic                                held_write_nxt;
  rb_rsp_t                             rsp_nxt;

  logic         [           IRQ_W-1:0] irq_set;
  logic         [           IRQ_W-1:0] irq_clear;
  logic         [        NUM_RAMS-1:0] ecc_uncorr_clear;
  logic         [        RAM_REGS-1:0] ecc_uncorr_word;
  logic         [      AXI_DATA_W-1:0] status_word;
  logic                                select;
  page_offset_t                        offset;
  logic                                write;
  logic         [      AXI_DATA_W-1:0] wdata;
  logic                                action;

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
  // Request cycle
  // ===========================================================================
  // The answer is formed here and a write is held for the response cycle.
  // COUNTER_CLEAR and BANK_SWITCH are held as their decoded pulses, so the
  // counters clear and the switch starts at the same edge as every other
  // write takes effect.
  always_comb begin
    select            = i_rb_req.valid && (i_rb_req.addr[RB_ADDR_W-1:PAGE_OFFSET_W] == PAGE_GLOBAL);
    offset            = i_rb_req.addr[PAGE_OFFSET_W-1:0];
    write             = i_rb_req.write;
    wdata             = i_rb_req.wdata;
    action            = wdata[GLB_ACTION_BIT];

    held_write_nxt    = 1'b0;
    counter_clear_nxt = 1'b0;
    bank_request_nxt  = 1'b0;
    rsp_nxt           = '0;

    if (select) begin
      rsp_nxt.ack    = 1'b1;
      held_write_nxt = write;
      case (offset)
        GLB_ID: begin
          rsp_nxt.rdata = ID_VALUE;
        end
        GLB_VERSION: begin
          rsp_nxt.rdata = VERSION_VALUE;
        end
        GLB_CTRL: begin
          rsp_nxt.rdata[GCTRL_W-1:0] = ctrl_r;
        end
        GLB_STATUS: begin
          rsp_nxt.rdata = status_word;
        end
        GLB_IRQ_STATUS: begin
          rsp_nxt.rdata[IRQ_W-1:0] = irq_status_r;
        end
        GLB_IRQ_ENABLE: begin
          rsp_nxt.rdata[IRQ_W-1:0] = irq_enable_r;
        end
        GLB_SCRUB_INTERVAL: begin
          rsp_nxt.rdata[SCRUB_INTERVAL_W-1:0] = scrub_interval_r;
        end
        GLB_COUNTER_CLEAR: begin
          counter_clear_nxt = write && action;
        end
        GLB_BANK_SWITCH: begin
          // A second switch request while one is in flight is refused.
          if (write && action) begin
            if (switch_pending_r) begin
              rsp_nxt.err    = 1'b1;
              held_write_nxt = 1'b0;
            end else begin
              bank_request_nxt = 1'b1;
            end
          end
        end
        GLB_ECC_UNCORR: begin
          rsp_nxt.rdata[RAM_REGS-1:0] = ecc_uncorr_word;
        end
        default: begin
          rsp_nxt.ack    = 1'b0;
          held_write_nxt = 1'b0;
        end
      endcase
    end
  end

  // ===========================================================================
  // Response cycle
  // ===========================================================================
  always_comb begin
    ctrl_nxt           = ctrl_r;
    irq_enable_nxt     = irq_enable_r;
    scrub_interval_nxt = scrub_interval_r;
    irq_clear          = '0;
    ecc_uncorr_clear   = '0;

    if (held_write_r) begin
      case (held_offset_r)
        GLB_CTRL: begin
          ctrl_nxt = global_ctrl_t'(held_data_r[GCTRL_W-1:0]);
        end
        GLB_IRQ_STATUS: begin
          irq_clear = held_data_r[IRQ_W-1:0];
        end
        GLB_IRQ_ENABLE: begin
          irq_enable_nxt = held_data_r[IRQ_W-1:0];
        end
        GLB_SCRUB_INTERVAL: begin
          scrub_interval_nxt = held_data_r[SCRUB_INTERVAL_W-1:0];
        end
        GLB_ECC_UNCORR: begin
          ecc_uncorr_clear[RAM_FW-1:0] = held_data_r[RAM_FW-1:0];
          ecc_uncorr_clear[RAM_FW]     = held_data_r[RAM_REG_FW];
        end
        default: begin
        end
      endcase
    end

    // an event in the cycle of a clear stays set
    irq_status_nxt     = (irq_status_r & ~irq_clear) | irq_set;
    ecc_uncorr_nxt     = (ecc_uncorr_r & ~ecc_uncorr_clear) | i_ecc_uncorrected;
    switch_pending_nxt = bank_request_r || (switch_pending_r && !i_bank_done);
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
      counter_clear_r  <= 1'b0;
      bank_request_r   <= 1'b0;
      held_write_r     <= 1'b0;
      held_offset_r    <= '0;
      held_data_r      <= '0;
      irq_r            <= 1'b0;
      rsp_r            <= '0;
    end else begin
      ctrl_r           <= ctrl_nxt;
      irq_status_r     <= irq_status_nxt;
      irq_enable_r     <= irq_enable_nxt;
      scrub_interval_r <= scrub_interval_nxt;
      ecc_uncorr_r     <= ecc_uncorr_nxt;
      switch_pending_r <= switch_pending_nxt;
      counter_clear_r  <= counter_clear_nxt;
      bank_request_r   <= bank_request_nxt;
      held_write_r     <= held_write_nxt;
      held_offset_r    <= offset;
      held_data_r      <= wdata;
      irq_r            <= |(irq_status_r & irq_enable_r);
      rsp_r            <= rsp_nxt;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  assign o_rb_rsp         = rsp_r;
  assign o_ctrl           = ctrl_r;
  assign o_scrub_interval = scrub_interval_r;
  assign o_counter_clear  = counter_clear_r;
  assign o_bank_request   = bank_request_r;
  assign o_switch_pending = switch_pending_r;
  assign o_irq            = irq_r;

  // Only error events raise interrupts, and no field uses the top data bits
  // verilator lint_off UNUSEDSIGNAL
  logic unused_inputs;
  assign unused_inputs = ^{i_events, held_data_r};
  // verilator lint_on UNUSEDSIGNAL

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_bank_done_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_bank_done |-> switch_pending_r && !bank_request_r)
  else $error("mi_csr_global: bank switch done with none pending");

  a_flow_uncorr_bit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_ecc_uncorrected[RAM_FW] |=> ecc_uncorr_word[RAM_REG_FW])
  else $error("mi_csr_global: flow-record error not in ECC_UNCORR bit 30");

  a_one_bank_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bank_request_r |-> !switch_pending_r)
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
    held_write_r || counter_clear_r || bank_request_r |-> !i_rb_req.valid)
  else $error("mi_csr_global: request in the response cycle of a write");
`endif

endmodule
