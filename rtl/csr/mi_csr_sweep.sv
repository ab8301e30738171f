// =============================================================================
// mi_csr_sweep.sv : table RAM reset sweep address counter
// =============================================================================

module mi_csr_sweep
  import mi_pkg::*;
  import mi_csr_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    output logic                    o_sweep_active,
    output logic [SWEEP_ADDR_W-1:0] o_sweep_addr
);

  localparam logic [SWEEP_ADDR_W-1:0] LAST_ADDR = SWEEP_ADDR_W'(SWEEP_WORDS - 1);

  logic                    active_r;
  logic [SWEEP_ADDR_W-1:0] addr_r;

  // Active from reset, so the first cycle after reset already writes word 0
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b1;
      addr_r   <= '0;
    end else if (active_r) begin
      addr_r <= addr_r + 1'b1;
      if (addr_r == LAST_ADDR) begin
        active_r <= 1'b0;
      end
    end
  end

  assign o_sweep_active = active_r;
  assign o_sweep_addr   = addr_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_addr_counts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && $past(
      active_r
  ) && active_r |-> addr_r == $past(
      addr_r
  ) + 1'b1)
  else $error("mi_csr_sweep: sweep address skipped a word");

  a_stays_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !active_r |=> !active_r)
  else $error("mi_csr_sweep: sweep restarted without a reset");
`endif

endmodule
