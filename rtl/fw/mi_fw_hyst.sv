// =============================================================================
// mi_fw_hyst.sv : per-queue hysteresis entries
// =============================================================================

module mi_fw_hyst
  import mi_pkg::*;
  import mi_fw_pkg::*;
(
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    input  fw_access_e                            i_kind,
    input  logic       [         QID_W-1:0]       i_queue,
    input  logic       [   FW_THRESH_W-1:0]       i_latency,
    input  logic       [       DEPTH_W-1:0]       i_depth,
    input  logic       [FW_TABLE_WORDS-1:0][31:0] i_wdata,
    // One cycle after the access
    output logic                                  o_up,
    output logic                                  o_down,
    output fw_hyst_t                              o_entry
);

  // ===========================================================================
  // Entries
  // ===========================================================================
  // Read, compare and write back in one cycle, so consecutive accesses to a
  // queue need no forwarding.
  fw_hyst_t [ NUM_QUEUES-1:0] entry_r;
  fw_hyst_t                   current;
  fw_hyst_t                   written;
  fw_hyst_t                   updated;
  logic     [FW_THRESH_W-1:0] metric;
  logic                       reach_high;
  logic                       reach_low;
  logic                       up;
  logic                       down;

  assign current = entry_r[i_queue];
  assign metric = current.depth_metric ? FW_THRESH_W'(i_depth) : i_latency;
  assign reach_high = (metric >= current.high);
  assign reach_low = (metric <= current.low);

  assign up = (i_kind == FW_ACC_FRAME) && current.enable && !current.state && reach_high;
  assign down = (i_kind == FW_ACC_FRAME) && current.enable && current.state && reach_low;

  always_comb begin
    written.high         = {i_wdata[FWQ_WORD_CTRL][FWQ_HIGH32], i_wdata[FWQ_WORD_HIGH]};
    written.low          = {i_wdata[FWQ_WORD_CTRL][FWQ_LOW32], i_wdata[FWQ_WORD_LOW]};
    written.depth_metric = i_wdata[FWQ_WORD_CTRL][FWQ_DEPTH];
    written.enable       = i_wdata[FWQ_WORD_CTRL][FWQ_ENABLE];
    written.state        = i_wdata[FWQ_WORD_CTRL][FWQ_STATE];
  end

  always_comb begin
    updated = current;
    if (i_kind == FW_ACC_WRITE) begin
      updated = written;
    end else if (up) begin
      updated.state = 1'b1;
    end else if (down) begin
      updated.state = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      entry_r <= '0;
      o_up    <= 1'b0;
      o_down  <= 1'b0;
    end else begin
      if (i_kind != FW_ACC_NONE) begin
        entry_r[i_queue] <= updated;
      end
      o_up   <= up;
      o_down <= down;
    end
  end

  always_ff @(posedge i_clk) begin
    o_entry <= current;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
  a_one_crossing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_up && o_down))
  else $error("mi_fw_hyst: upward and downward crossing at once");

  a_crossing_moves :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) up |=> entry_r[$past(i_queue)].state)
  else $error("mi_fw_hyst: upward crossing left the entry low");

endmodule
