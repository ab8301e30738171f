// =============================================================================
// mi_fw_hyst_probe.sv : hysteresis entries with their array brought out
// =============================================================================

module mi_fw_hyst_probe
  import mi_pkg::*;
  import mi_fw_pkg::*;
#(
    localparam int TABLE_WORDS = 3
) (
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    input  fw_access_e                         i_kind,
    input  logic       [      QID_W-1:0]       i_queue,
    input  logic       [FW_THRESH_W-1:0]       i_latency,
    input  logic       [    DEPTH_W-1:0]       i_depth,
    input  logic       [TABLE_WORDS-1:0][31:0] i_wdata,
    output logic                               o_up,
    output logic                               o_down,
    output fw_hyst_t                           o_entry,
    output fw_hyst_t   [ NUM_QUEUES-1:0]       o_entries
);

  // The unit is read apart from the proof harness, because its own
  // assertions use implications that Yosys does not take. The harness sees
  // the array through this wrapper.
  mi_fw_hyst u_hyst (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_kind   (i_kind),
      .i_queue  (i_queue),
      .i_latency(i_latency),
      .i_depth  (i_depth),
      .i_wdata  (i_wdata),
      .o_up     (o_up),
      .o_down   (o_down),
      .o_entry  (o_entry)
  );

  assign o_entries = u_hyst.entry_r;

endmodule
