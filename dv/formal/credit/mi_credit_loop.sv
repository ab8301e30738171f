// =============================================================================
// mi_credit_loop.sv : receive unit, delay line and header-result FIFO
// =============================================================================

module mi_credit_loop
  import mi_pkg::*;
#(
    parameter int SIDE_AT = PRS_LAT,
    parameter int HP_LEN = PRS_LAT + NUM_STAGES * STAGE_LAT + TMD_LAT,
    localparam int DL_USED_W = $clog2(DL_BEATS + 1),
    localparam int HRF_USED_W = $clog2(HRF_DEPTH + 1),
    localparam int SIDE_USED_W = $clog2(SIDE_DEPTH + 1),
    localparam int CREDIT_W = $clog2(HRF_DEPTH + 1)
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_s_tvalid,
    output logic                        o_s_tready,
    input  logic      [     DATA_W-1:0] i_s_tdata,
    input  logic      [     KEEP_W-1:0] i_s_tkeep,
    input  logic                        i_s_tlast,
    input  logic                        i_s_sof,
    input  sideband_t                   i_s_sb,
    input  rb_req_t                     i_rb_req,
    input  logic                        i_sweep_active,
    input  logic                        i_maint_valid,
    input  maint_t                      i_maint,
    input  logic                        i_maint_long,
    output logic                        o_maint_ready,
    input  logic                        i_dl_pop_ready,
    input  logic                        i_hrf_pop_ready,
    // Flow control seen by the proof
    output logic                        o_dl_push,
    output logic                        o_dl_push_ready,
    output logic      [  DL_USED_W-1:0] o_dl_used,
    output logic                        o_side_push,
    output logic                        o_side_push_ready,
    output logic                        o_side_valid,
    output logic      [SIDE_USED_W-1:0] o_side_used,
    output logic                        o_hrf_push,
    output logic                        o_hrf_push_ready,
    output logic      [ HRF_USED_W-1:0] o_hrf_used,
    output logic                        o_hrf_pop,
    output logic      [            7:0] o_hp_count,
    output logic      [   CREDIT_W-1:0] o_credits
);

  // The header path stands here as a delay line of frame flags. It has a
  // fixed length and drops no slot, so only the frame flag matters to the
  // credits. The FIFOs carry one bit because no entry content reaches the
  // credit loop.
  rb_rsp_t       rx_rsp;
  rx_slot_t      rx_slot;
  dl_beat_t      dl_beat;
  frame_events_t rx_events;
  logic          dl_pop_valid;
  logic          dl_pop_data;
  logic          hrf_pop_valid;
  logic          hrf_pop_data;
  logic          side_pop_data;

  mi_rx u_rx (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_s_tvalid    (i_s_tvalid),
      .o_s_tready    (o_s_tready),
      .i_s_tdata     (i_s_tdata),
      .i_s_tkeep     (i_s_tkeep),
      .i_s_tlast     (i_s_tlast),
      .i_s_sof       (i_s_sof),
      .i_s_sb        (i_s_sb),
      .i_rb_req      (i_rb_req),
      .o_rb_rsp      (rx_rsp),
      .i_sweep_active(i_sweep_active),
      .i_maint_valid (i_maint_valid),
      .i_maint       (i_maint),
      .i_maint_long  (i_maint_long),
      .o_maint_ready (o_maint_ready),
      .o_slot        (rx_slot),
      .o_dl_push     (o_dl_push),
      .o_dl_beat     (dl_beat),
      .i_dl_used     (9'(o_dl_used)),
      .i_hrf_pop     (o_hrf_pop),
      .o_events      (rx_events)
  );

  mi_fifo_dw #(
      .DEPTH(DL_BEATS),
      .WIDTH(1)
  ) u_delay_line (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(o_dl_push),
      .o_push_ready(o_dl_push_ready),
      .i_push_data (dl_beat.last),
      .o_pop_valid (dl_pop_valid),
      .i_pop_ready (i_dl_pop_ready),
      .o_pop_data  (dl_pop_data),
      .o_used      (o_dl_used)
  );

  // ===========================================================================
  // Header path
  // ===========================================================================
  logic [HP_LEN-1:0] hp_frame_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hp_frame_r <= '0;
    end else begin
      hp_frame_r <= {hp_frame_r[HP_LEN-2:0], rx_slot.kind == SLOT_FRAME};
    end
  end

  assign o_hp_count  = 8'($countones(hp_frame_r));
  assign o_side_push = hp_frame_r[SIDE_AT-1];
  assign o_hrf_push  = hp_frame_r[HP_LEN-1];

  mi_fifo_dw #(
      .DEPTH(SIDE_DEPTH),
      .WIDTH(1)
  ) u_side (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(o_side_push),
      .o_push_ready(o_side_push_ready),
      .i_push_data (1'b0),
      .o_pop_valid (o_side_valid),
      .i_pop_ready (o_hrf_push),
      .o_pop_data  (side_pop_data),
      .o_used      (o_side_used)
  );

  mi_fifo_dw #(
      .DEPTH(HRF_DEPTH),
      .WIDTH(1)
  ) u_hrf (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(o_hrf_push),
      .o_push_ready(o_hrf_push_ready),
      .i_push_data (1'b0),
      .o_pop_valid (hrf_pop_valid),
      .i_pop_ready (i_hrf_pop_ready),
      .o_pop_data  (hrf_pop_data),
      .o_used      (o_hrf_used)
  );

  assign o_hrf_pop = hrf_pop_valid & i_hrf_pop_ready;
  assign o_credits = u_rx.frames_r;

  logic unused_outputs;
  assign unused_outputs = ^{rx_rsp, rx_slot, dl_beat, rx_events, dl_pop_valid, dl_pop_data,
                            hrf_pop_data, side_pop_data};

endmodule
