// =============================================================================
// mi_csr_ecc_log.sv : per-RAM SECDED error counts and last error
// =============================================================================

module mi_csr_ecc_log
  import mi_pkg::*;
  import mi_csr_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  rb_req_t                   i_rb_req,
    output rb_rsp_t                   o_rb_rsp,
    input  ecc_event_t [NUM_RAMS-1:0] i_ecc,
    input  logic                      i_clear
);

  localparam int RAM_SEL_W = $clog2(NUM_RAMS);

  // ===========================================================================
  // Log per RAM
  // ===========================================================================
  logic [NUM_RAMS-1:0][     COUNTER_W-1:0] corr_r;
  logic [NUM_RAMS-1:0][     COUNTER_W-1:0] uncorr_r;
  logic [NUM_RAMS-1:0][    ECC_ADDR_W-1:0] addr_r;
  logic [NUM_RAMS-1:0][ECC_SYNDROME_W-1:0] syndrome_r;
  logic [NUM_RAMS-1:0]                     last_uncorr_r;

  // Counts are cleared by COUNTER_CLEAR, the last error is kept.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      corr_r        <= '0;
      uncorr_r      <= '0;
      addr_r        <= '0;
      syndrome_r    <= '0;
      last_uncorr_r <= '0;
    end else begin
      for (int r = 0; r < NUM_RAMS; r++) begin
        if (i_clear) begin
          corr_r[r]   <= '0;
          uncorr_r[r] <= '0;
        end else begin
          if (i_ecc[r].corrected) begin
            corr_r[r] <= corr_r[r] + 1'b1;
          end
          if (i_ecc[r].uncorrected) begin
            uncorr_r[r] <= uncorr_r[r] + 1'b1;
          end
        end
        if (i_ecc[r].corrected || i_ecc[r].uncorrected) begin
          addr_r[r]        <= i_ecc[r].addr;
          syndrome_r[r]    <= i_ecc[r].syndrome;
          last_uncorr_r[r] <= i_ecc[r].uncorrected;
        end
      end
    end
  end

  // ===========================================================================
  // Register access
  // ===========================================================================
  logic    [  ECC_RAM_W-1:0] ram;
  logic                      stage_ram;
  logic                      flow_ram;
  logic    [  RAM_SEL_W-1:0] ram_sel;
  logic    [ECC_FIELD_W-1:0] field;
  rb_rsp_t                   rsp_nxt;
  rb_rsp_t                   rsp_r;

  // Register RAM number to log entry
  always_comb begin
    ram       = i_rb_req.addr[BLOCK_OFFSET_W-1:ECC_ENTRY_LSB];
    stage_ram = 32'(ram) < 32'(RAM_FW);
    flow_ram  = ram == ECC_RAM_W'(RAM_REG_FW);
    ram_sel   = flow_ram ? RAM_SEL_W'(RAM_FW) : RAM_SEL_W'(ram);
  end

  always_comb begin
    field   = i_rb_req.addr[ECC_ENTRY_LSB-1:WORD_LSB];
    rsp_nxt = '0;
    if (i_rb_req.valid && (i_rb_req.addr[RB_ADDR_W-1:BLOCK_OFFSET_W] == PAGE_ECC)
        && (stage_ram || flow_ram)) begin
      rsp_nxt.ack = 1'b1;
      if (!i_rb_req.write) begin
        unique case (field)
          ECC_REG_CORR:   rsp_nxt.rdata = corr_r[ram_sel];
          ECC_REG_UNCORR: rsp_nxt.rdata = uncorr_r[ram_sel];
          ECC_REG_ADDR:   rsp_nxt.rdata[ECC_ADDR_W-1:0] = addr_r[ram_sel];
          ECC_REG_INFO: begin
            rsp_nxt.rdata[ECC_SYNDROME_W-1:0] = syndrome_r[ram_sel];
            rsp_nxt.rdata[ECC_INFO_UNCORR]    = last_uncorr_r[ram_sel];
          end
        endcase
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_r <= '0;
    end else begin
      rsp_r <= rsp_nxt;
    end
  end

  assign o_rb_rsp = rsp_r;

  // The log is read-only, so write data is never used
  // verilator lint_off UNUSEDSIGNAL
  logic unused_wdata;
  assign unused_wdata = ^i_rb_req.wdata;
  // verilator lint_on UNUSEDSIGNAL

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  if (NUM_STAGES > MAP_STAGES) begin : g_stage_count
    $error("NUM_STAGES %0d is past the %0d stage slots of the map", NUM_STAGES, MAP_STAGES);
  end

  a_log_select_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rsp_nxt.ack |-> int'(ram_sel) < NUM_RAMS)
  else $error("mi_csr_ecc_log: log select %0d out of range", ram_sel);

  a_flow_log_selected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rsp_nxt.ack && flow_ram |-> int'(ram_sel) == RAM_FW)
  else $error("mi_csr_ecc_log: RAM 30 does not select the flow-record log");

  a_counts_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && !$past(
      i_clear
  ) |-> uncorr_r[0] - $past(
      uncorr_r[0]
  ) == COUNTER_W'($past(
      i_ecc[0].uncorrected
  )))
  else $error("mi_csr_ecc_log: uncorrected count of RAM 0 did not follow its event");
`endif

endmodule
