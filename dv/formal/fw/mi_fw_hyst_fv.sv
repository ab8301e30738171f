// =============================================================================
// mi_fw_hyst_fv.sv : hysteresis entry proof harness
// =============================================================================

module mi_fw_hyst_fv
  import mi_pkg::*;
  import mi_fw_pkg::*;
#(
    localparam int TABLE_WORDS = 3
) (
    input logic                               i_clk,
    input logic                               i_rst_n,
    input fw_access_e                         i_kind,
    input logic       [      QID_W-1:0]       i_queue,
    input logic       [FW_THRESH_W-1:0]       i_latency,
    input logic       [    DEPTH_W-1:0]       i_depth,
    input logic       [TABLE_WORDS-1:0][31:0] i_wdata,
    input logic       [      QID_W-1:0]       i_track
);

  // The reference follows one queue, any constant, so the properties hold
  // for every queue. It applies each access whole, in arrival order.
  localparam int WORD_HIGH = 0;
  localparam int WORD_LOW = 1;
  localparam int WORD_CTRL = 2;

  logic                      up;
  logic                      down;
  fw_hyst_t                  entry;
  fw_hyst_t [NUM_QUEUES-1:0] entries;

  mi_fw_hyst_probe u_dut (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_kind   (i_kind),
      .i_queue  (i_queue),
      .i_latency(i_latency),
      .i_depth  (i_depth),
      .i_wdata  (i_wdata),
      .o_up     (up),
      .o_down   (down),
      .o_entry  (entry),
      .o_entries(entries)
  );

  // ===========================================================================
  // Serial reference of the tracked queue
  // ===========================================================================
  logic                       reset_seen_r = 1'b0;
  logic     [      QID_W-1:0] track_r;
  fw_hyst_t                   ref_r;
  fw_hyst_t                   ref_written;
  logic                       tracked;
  logic     [FW_THRESH_W-1:0] ref_metric;
  logic                       ref_up;
  logic                       ref_down;
  logic                       expect_r;
  logic                       expect_up_r;
  logic                       expect_down_r;
  fw_hyst_t                   expect_entry_r;

  assign tracked = reset_seen_r && i_rst_n && (i_queue == track_r);
  assign ref_metric = ref_r.depth_metric ? FW_THRESH_W'(i_depth) : i_latency;
  assign ref_up = (i_kind == FW_ACC_FRAME) && ref_r.enable && !ref_r.state &&
      (ref_metric >= ref_r.high);
  assign ref_down = (i_kind == FW_ACC_FRAME) && ref_r.enable && ref_r.state &&
      (ref_metric <= ref_r.low);

  always_comb begin
    ref_written.high         = {i_wdata[WORD_CTRL][FWQ_HIGH32], i_wdata[WORD_HIGH]};
    ref_written.low          = {i_wdata[WORD_CTRL][FWQ_LOW32], i_wdata[WORD_LOW]};
    ref_written.depth_metric = i_wdata[WORD_CTRL][FWQ_DEPTH];
    ref_written.enable       = i_wdata[WORD_CTRL][FWQ_ENABLE];
    ref_written.state        = i_wdata[WORD_CTRL][FWQ_STATE];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reset_seen_r <= 1'b1;
      ref_r        <= '0;
      expect_r     <= 1'b0;
    end else begin
      expect_r <= tracked;
      if (tracked && i_kind == FW_ACC_WRITE) begin
        ref_r <= ref_written;
      end else if (tracked && ref_up) begin
        ref_r.state <= 1'b1;
      end else if (tracked && ref_down) begin
        ref_r.state <= 1'b0;
      end
    end
    track_r        <= i_track;
    expect_up_r    <= ref_up;
    expect_down_r  <= ref_down;
    expect_entry_r <= ref_r;
  end

  // ===========================================================================
  // Induction invariant
  // ===========================================================================
  p_entry_newest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) entries[track_r] == ref_r)
  else $error("mi_fw_hyst_fv: queue %0d holds a stale entry", track_r);

  // ===========================================================================
  // Environment
  // ===========================================================================
  // mi_fw sends frames, reads and writes to the entries, never a scrub
  e_reset_first :
  assume property (@(posedge i_clk) reset_seen_r || !i_rst_n);

  e_track_constant :
  assume property (@(posedge i_clk) !reset_seen_r || i_track == track_r);

  e_table_access :
  assume property (@(posedge i_clk) 32'(i_kind) <= 32'(FW_ACC_WRITE));

  // ===========================================================================
  // Properties
  // ===========================================================================
  p_entry_serial :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !expect_r || entry == expect_entry_r)
  else $error("mi_fw_hyst_fv: queue %0d entry differs from serial order", track_r);

  p_crossing_serial :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !expect_r || (up == expect_up_r && down == expect_down_r))
  else $error("mi_fw_hyst_fv: queue %0d crossing differs from serial order", track_r);

endmodule
