// =============================================================================
// mi_credit_fv.sv : delay line and header-result FIFO overflow proof harness
// =============================================================================

module mi_credit_fv
  import mi_pkg::*;
(
    input logic                   i_clk,
    input logic                   i_rst_n,
    input logic                   i_s_tvalid,
    input logic      [DATA_W-1:0] i_s_tdata,
    input logic      [KEEP_W-1:0] i_s_tkeep,
    input logic                   i_s_tlast,
    input logic                   i_s_sof,
    input sideband_t              i_s_sb,
    input rb_req_t                i_rb_req,
    input logic                   i_sweep_active,
    input logic                   i_maint_valid,
    input maint_t                 i_maint,
    input logic                   i_maint_long,
    input logic                   i_dl_pop_ready,
    input logic                   i_hrf_pop_ready
);

  // Every input, maintenance request, sweep and pop is free, so the
  // properties hold for any traffic, any maintenance and any output stall.
  localparam int DL_USED_W = $clog2(DL_BEATS + 1);
  localparam int HRF_USED_W = $clog2(HRF_DEPTH + 1);
  localparam int SIDE_USED_W = $clog2(SIDE_DEPTH + 1);
  localparam int CREDIT_W = $clog2(HRF_DEPTH + 1);

  logic                   s_tready;
  logic                   maint_ready;
  logic                   dl_push;
  logic                   dl_push_ready;
  logic [  DL_USED_W-1:0] dl_used;
  logic                   side_push;
  logic                   side_push_ready;
  logic                   side_valid;
  logic [SIDE_USED_W-1:0] side_used;
  logic                   hrf_push;
  logic                   hrf_push_ready;
  logic [ HRF_USED_W-1:0] hrf_used;
  logic                   hrf_pop;
  logic [            7:0] hp_count;
  logic [   CREDIT_W-1:0] credits;

  mi_credit_loop u_loop (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_s_tvalid       (i_s_tvalid),
      .o_s_tready       (s_tready),
      .i_s_tdata        (i_s_tdata),
      .i_s_tkeep        (i_s_tkeep),
      .i_s_tlast        (i_s_tlast),
      .i_s_sof          (i_s_sof),
      .i_s_sb           (i_s_sb),
      .i_rb_req         (i_rb_req),
      .i_sweep_active   (i_sweep_active),
      .i_maint_valid    (i_maint_valid),
      .i_maint          (i_maint),
      .i_maint_long     (i_maint_long),
      .o_maint_ready    (maint_ready),
      .i_dl_pop_ready   (i_dl_pop_ready),
      .i_hrf_pop_ready  (i_hrf_pop_ready),
      .o_dl_push        (dl_push),
      .o_dl_push_ready  (dl_push_ready),
      .o_dl_used        (dl_used),
      .o_side_push      (side_push),
      .o_side_push_ready(side_push_ready),
      .o_side_valid     (side_valid),
      .o_side_used      (side_used),
      .o_hrf_push       (hrf_push),
      .o_hrf_push_ready (hrf_push_ready),
      .o_hrf_used       (hrf_used),
      .o_hrf_pop        (hrf_pop),
      .o_hp_count       (hp_count),
      .o_credits        (credits)
  );

  // ===========================================================================
  // Environment
  // ===========================================================================
  logic reset_seen_r = 1'b0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reset_seen_r <= 1'b1;
    end
  end

  e_reset_first :
  assume property (@(posedge i_clk) reset_seen_r || !i_rst_n);

  // ===========================================================================
  // Overflow
  // ===========================================================================
  p_delay_line_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !dl_push || dl_push_ready)
  else $error("mi_credit_fv: delay line write while full, %0d held", dl_used);

  p_result_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !hrf_push || hrf_push_ready)
  else $error("mi_credit_fv: header result pushed while full, %0d held", hrf_used);

  p_side_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !side_push || side_push_ready)
  else $error("mi_credit_fv: side entry pushed while full, %0d held", side_used);

  p_side_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !hrf_push || side_valid)
  else $error("mi_credit_fv: header result without its side entry");

  p_pop_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !hrf_pop || credits != '0)
  else $error("mi_credit_fv: header result popped with no frame counted");

  // ===========================================================================
  // Induction invariants
  // ===========================================================================
  // Frames counted by mi_rx cover the header path and the FIFO
  p_credit_cover :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(hrf_used) + 32'(hp_count) <= 32'(credits))
  else
    $error(
        "mi_credit_fv: %0d credits for %0d results and %0d slots in flight",
        credits,
        hrf_used,
        hp_count
    );

endmodule
