// =============================================================================
// mi_rx_probe.sv : receive unit with its credit state brought out
// =============================================================================

module mi_rx_probe
  import mi_pkg::*;
#(
    localparam int CREDIT_W = $clog2(HRF_DEPTH + 1)
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_s_tvalid,
    output logic                         o_s_tready,
    input  logic          [  DATA_W-1:0] i_s_tdata,
    input  logic          [  KEEP_W-1:0] i_s_tkeep,
    input  logic                         i_s_tlast,
    input  logic                         i_s_sof,
    input  sideband_t                    i_s_sb,
    input  rb_req_t                      i_rb_req,
    output rb_rsp_t                      o_rb_rsp,
    input  logic                         i_sweep_active,
    input  logic                         i_maint_valid,
    input  maint_t                       i_maint,
    input  logic                         i_maint_long,
    output logic                         o_maint_ready,
    output rx_slot_t                     o_slot,
    output logic                         o_dl_push,
    output dl_beat_t                     o_dl_beat,
    input  logic          [         8:0] i_dl_used,
    input  logic                         i_hrf_pop,
    output frame_events_t                o_events,
    // Credit state
    output logic          [CREDIT_W-1:0] o_credits,
    output logic                         o_tready_r,
    output logic                         o_in_valid,
    output logic                         o_in_first,
    output logic                         o_held_valid,
    output logic                         o_held_pending,
    output logic                         o_held_sane,
    output logic                         o_port_sane
);

  // The unit is read apart from the proof harness, because its own
  // assertions use implications that Yosys does not take. The harness sees
  // the credit state through this wrapper.
  localparam logic [1:0] INDEX_FIRST = 2'd1;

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
      .o_rb_rsp      (o_rb_rsp),
      .i_sweep_active(i_sweep_active),
      .i_maint_valid (i_maint_valid),
      .i_maint       (i_maint),
      .i_maint_long  (i_maint_long),
      .o_maint_ready (o_maint_ready),
      .o_slot        (o_slot),
      .o_dl_push     (o_dl_push),
      .o_dl_beat     (o_dl_beat),
      .i_dl_used     (i_dl_used),
      .i_hrf_pop     (i_hrf_pop),
      .o_events      (o_events)
  );

  // A held first beat still owes its frame a slot or a void close when it
  // is open, deferred, or an empty one-beat frame
  assign o_credits = u_rx.frames_r;
  assign o_tready_r = u_rx.tready_r;
  assign o_in_valid = u_rx.in_valid_r;
  assign o_in_first = u_rx.in_valid_r && u_rx.in_sof_r;
  assign o_held_valid = u_rx.held_valid;
  assign o_held_pending = u_rx.u_frame.held_valid_r &&
      (u_rx.u_frame.held_index_r == INDEX_FIRST) &&
      (!u_rx.u_frame.held_last_r || u_rx.u_frame.held_defer_r ||
       (u_rx.u_frame.held_count_r == '0));


  // A held beat has a position, and a deferred slot belongs to a held
  // one-beat frame with bytes and has no beat behind it
  assign o_held_sane = (!u_rx.u_frame.held_valid_r || (u_rx.u_frame.held_index_r != '0)) &&
      (!u_rx.u_frame.held_defer_r || (u_rx.u_frame.held_valid_r &&
       (u_rx.u_frame.held_index_r == INDEX_FIRST) && u_rx.u_frame.held_last_r &&
       (u_rx.u_frame.held_count_r != '0) && !u_rx.in_valid_r));

  // The port's view of the open frame matches the input and staging
  // registers behind it
  logic in_frame;
  logic held_open;

  assign held_open = u_rx.u_frame.held_valid_r && !u_rx.u_frame.held_last_r;
  assign in_frame = u_rx.in_valid_r && (u_rx.in_sof_r || held_open);
  assign o_port_sane = in_frame ?
      (u_rx.port_open_r == !u_rx.in_last_r) &&
      (u_rx.port_one_r == (u_rx.in_sof_r && !u_rx.in_last_r)) :
      (u_rx.port_open_r == held_open) &&
      (u_rx.port_one_r == (held_open && (u_rx.u_frame.held_index_r == INDEX_FIRST)));

endmodule
