// =============================================================================
// mi_credit_fv.sv : delay line and header-result FIFO overflow proof harness
// =============================================================================

module mi_credit_fv
  import mi_pkg::*;
#(
    parameter int SIDE_AT = PRS_LAT,
    parameter int HP_LEN  = PRS_LAT + NUM_STAGES * STAGE_LAT + FW_LAT
) (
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

  // The smallest subsystem that holds the credit loop: mi_rx, the delay
  // line, the side FIFO and the header-result FIFO wired as in mi_top. The
  // header path stands here as a delay line of frame flags, because it has
  // a fixed length and drops no slot. The FIFOs carry one bit, because no
  // entry content reaches the credits. Every input, maintenance request,
  // sweep and pop is free.
  localparam int DL_USED_W = $clog2(DL_BEATS + 1);
  localparam int HRF_USED_W = $clog2(HRF_DEPTH + 1);
  localparam int SIDE_USED_W = $clog2(SIDE_DEPTH + 1);
  localparam int CREDIT_W = $clog2(HRF_DEPTH + 1);
  // Output stage of mi_fifo_dw
  localparam int STAGE_SLOTS = 5;

  // ===========================================================================
  // Receive unit and delay line
  // ===========================================================================
  logic                          s_tready;
  rb_rsp_t                       rb_rsp;
  logic                          maint_ready;
  rx_slot_t                      rx_slot;
  logic                          dl_push;
  dl_beat_t                      dl_beat;
  frame_events_t                 events;
  logic                          dl_push_ready;
  logic          [DL_USED_W-1:0] dl_used;
  logic                          dl_pop_valid;
  logic                          dl_pop_data;
  logic                          hrf_pop;
  logic          [ CREDIT_W-1:0] credits;
  logic                          tready_r;
  logic                          in_valid;
  logic                          in_first;
  logic                          held_valid;
  logic                          held_pending;
  logic                          held_sane;
  logic                          port_sane;

  mi_rx_probe u_rx (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_s_tvalid    (i_s_tvalid),
      .o_s_tready    (s_tready),
      .i_s_tdata     (i_s_tdata),
      .i_s_tkeep     (i_s_tkeep),
      .i_s_tlast     (i_s_tlast),
      .i_s_sof       (i_s_sof),
      .i_s_sb        (i_s_sb),
      .i_rb_req      (i_rb_req),
      .o_rb_rsp      (rb_rsp),
      .i_sweep_active(i_sweep_active),
      .i_maint_valid (i_maint_valid),
      .i_maint       (i_maint),
      .i_maint_long  (i_maint_long),
      .o_maint_ready (maint_ready),
      .o_slot        (rx_slot),
      .o_dl_push     (dl_push),
      .o_dl_beat     (dl_beat),
      .i_dl_used     (9'(dl_used)),
      .i_hrf_pop     (hrf_pop),
      .o_events      (events),
      .o_credits     (credits),
      .o_tready_r    (tready_r),
      .o_in_valid    (in_valid),
      .o_in_first    (in_first),
      .o_held_valid  (held_valid),
      .o_held_pending(held_pending),
      .o_held_sane   (held_sane),
      .o_port_sane   (port_sane)
  );

  mi_fifo_dw #(
      .DEPTH(DL_BEATS),
      .WIDTH(1)
  ) u_delay_line (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(dl_push),
      .o_push_ready(dl_push_ready),
      .i_push_data (dl_beat.last),
      .o_pop_valid (dl_pop_valid),
      .i_pop_ready (i_dl_pop_ready),
      .o_pop_data  (dl_pop_data),
      .o_used      (dl_used)
  );

  // ===========================================================================
  // Header path, side FIFO and header-result FIFO
  // ===========================================================================
  logic [     HP_LEN-1:0] hp_frame_r;
  logic                   side_push;
  logic                   side_push_ready;
  logic                   side_valid;
  logic                   side_pop_data;
  logic [SIDE_USED_W-1:0] side_used;
  logic                   hrf_push;
  logic                   hrf_push_ready;
  logic                   hrf_pop_valid;
  logic                   hrf_pop_data;
  logic [ HRF_USED_W-1:0] hrf_used;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hp_frame_r <= '0;
    end else begin
      hp_frame_r <= {hp_frame_r[HP_LEN-2:0], rx_slot.kind == SLOT_FRAME};
    end
  end

  assign side_push = hp_frame_r[SIDE_AT-1];
  assign hrf_push  = hp_frame_r[HP_LEN-1];

  mi_fifo_dw #(
      .DEPTH(SIDE_DEPTH),
      .WIDTH(1)
  ) u_side (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(side_push),
      .o_push_ready(side_push_ready),
      .i_push_data (1'b0),
      .o_pop_valid (side_valid),
      .i_pop_ready (hrf_push),
      .o_pop_data  (side_pop_data),
      .o_used      (side_used)
  );

  mi_fifo_dw #(
      .DEPTH(HRF_DEPTH),
      .WIDTH(1)
  ) u_hrf (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(hrf_push),
      .o_push_ready(hrf_push_ready),
      .i_push_data (1'b0),
      .o_pop_valid (hrf_pop_valid),
      .i_pop_ready (i_hrf_pop_ready),
      .o_pop_data  (hrf_pop_data),
      .o_used      (hrf_used)
  );

  assign hrf_pop = hrf_pop_valid & i_hrf_pop_ready;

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

  p_pop_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !hrf_pop || credits != '0)
  else $error("mi_credit_fv: header result popped with no frame counted");

  // ===========================================================================
  // Induction invariants
  // ===========================================================================
  // Every counted frame is in mi_rx, on the header path or in the FIFO, and
  // every beat the input has taken is in mi_rx or in the delay line.
  logic [CREDIT_W:0] owned;
  logic [      31:0] hp_count;
  logic [      31:0] side_expected;
  logic [      31:0] beats;

  assign owned = (CREDIT_W + 1)'(in_first) + (CREDIT_W + 1)'(held_pending) +
      (CREDIT_W + 1)'(rx_slot.kind == SLOT_FRAME);
  assign hp_count = 32'($countones(hp_frame_r));
  assign side_expected = 32'($countones(hp_frame_r[HP_LEN-1:SIDE_AT]));
  assign beats = 32'(dl_used) + 32'(in_valid) + 32'(held_valid) + 32'(dl_push);

  p_held_sane :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) held_sane)
  else $error("mi_credit_fv: staging register in a state no beat leads to");

  p_port_sane :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) port_sane)
  else $error("mi_credit_fv: input port and staging register disagree on the open frame");

  p_credit_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(credits) == 32'(hrf_used) + hp_count + 32'(owned))
  else
    $error(
        "mi_credit_fv: %0d credits for %0d results, %0d slots in flight, %0d in mi_rx",
        credits,
        hrf_used,
        hp_count,
        owned
    );

  p_credit_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(credits) <= HRF_DEPTH && (!tready_r || 32'(credits) < HRF_DEPTH))
  else $error("mi_credit_fv: %0d credits out of range", credits);

  p_side_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(side_used) == side_expected)
  else $error("mi_credit_fv: %0d side entries for %0d frames", side_used, side_expected);

  p_beat_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      beats <= DL_BEATS && (!tready_r || beats < DL_BEATS))
  else $error("mi_credit_fv: %0d beats held against %0d delay line entries", beats, DL_BEATS);

  // The FIFOs' own assertions are proved here too. These close their
  // induction: the output stage is never emptied while entries wait behind
  // it.
  function automatic logic fifo_sane(input int stage, input logic single, input logic pending,
                                     input int words);
    logic middle_empty;
    middle_empty = !pending && (words == 0);
    return (stage <= STAGE_SLOTS) && (!pending || (stage >= 1 && stage <= STAGE_SLOTS - 2)) &&
        ((words == 0) || (stage + (pending ? 2 : 0) >= 2)) &&
        (!(single && middle_empty) || (stage >= 1));
  endfunction

  p_fifo_delay_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fifo_sane(
      32'(u_delay_line.stage_count_r),
      u_delay_line.single_valid_r,
      u_delay_line.read_pending_r,
      32'(u_delay_line.ram_words_r)
  ))
  else
    $error(
        "mi_credit_fv: delay line stage %0d, single %0d, pending %0d, RAM words %0d",
        u_delay_line.stage_count_r,
        u_delay_line.single_valid_r,
        u_delay_line.read_pending_r,
        u_delay_line.ram_words_r
    );

  p_fifo_side :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fifo_sane(
      32'(u_side.stage_count_r),
      u_side.single_valid_r,
      u_side.read_pending_r,
      32'(u_side.ram_words_r)
  ))
  else
    $error(
        "mi_credit_fv: side FIFO stage %0d, single %0d, pending %0d, RAM words %0d",
        u_side.stage_count_r,
        u_side.single_valid_r,
        u_side.read_pending_r,
        u_side.ram_words_r
    );

  p_fifo_result :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fifo_sane(
      32'(u_hrf.stage_count_r), u_hrf.single_valid_r, u_hrf.read_pending_r, 32'(u_hrf.ram_words_r)
  ))
  else
    $error(
        "mi_credit_fv: header-result FIFO stage %0d, single %0d, pending %0d, RAM words %0d",
        u_hrf.stage_count_r,
        u_hrf.single_valid_r,
        u_hrf.read_pending_r,
        u_hrf.ram_words_r
    );

  logic unused_outputs;
  assign unused_outputs = ^{rb_rsp, maint_ready, events, dl_pop_valid, dl_pop_data, hrf_pop_data,
                            side_pop_data, side_valid, s_tready, dl_beat, rx_slot};

endmodule
