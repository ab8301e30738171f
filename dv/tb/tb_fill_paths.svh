// ============================================================================
// tb_fill_paths.svh : fill levels of the top-level FIFOs
// ============================================================================
// Included in tb_top for the RTL builds. The ports do not show which of the
// delay line and the header-result FIFO holds the input off, so the fill
// cover point reads the used counts of the FIFOs themselves.

// A netlist of mi_rpt (make gate-unit-mi_rpt) has no report FIFO instance,
// so its count reads 0 there and top_fill_reduced cannot run on that build.
`ifdef TB_GATE_MI_RPT
`define TB_FILL_REPORTS 0
`else
`define TB_FILL_REPORTS (mi_pkg::RPT_FIFO_BEATS - int'(u_dut.u_rpt.free_r))
`endif

always @(posedge clk) begin
  if (env != null && !env.in_reset) begin
    env.cover_points.sample_fill(int'(`TB_FILL_REPORTS), int'(u_dut.u_delay_line.o_used),
                                 int'(u_dut.u_hrf.o_used));
  end
end

`undef TB_FILL_REPORTS
