// =============================================================================
// mi_rx.sv : receive unit with input flow control
// =============================================================================

module mi_rx
  import mi_pkg::*;
#(
    localparam int DL_USED_W = 9
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_s_tvalid,
    output logic                          o_s_tready,
    input  logic          [   DATA_W-1:0] i_s_tdata,
    input  logic          [   KEEP_W-1:0] i_s_tkeep,
    input  logic                          i_s_tlast,
    input  logic                          i_s_sof,
    input  sideband_t                     i_s_sb,
    input  rb_req_t                       i_rb_req,
    output rb_rsp_t                       o_rb_rsp,
    input  logic                          i_sweep_active,
    input  logic                          i_maint_valid,
    input  maint_t                        i_maint,
    input  logic                          i_maint_long,
    output logic                          o_maint_ready,
    output rx_slot_t                      o_slot,
    output logic                          o_dl_push,
    output dl_beat_t                      o_dl_beat,
    input  logic          [DL_USED_W-1:0] i_dl_used,
    input  logic                          i_hrf_pop,
    output frame_events_t                 o_events
);

  localparam int DL_SUM_W = DL_USED_W + 1;
  localparam int CREDIT_W = $clog2(HRF_DEPTH + 1);
  localparam int MAINT_WAIT = 16;
  localparam int WAIT_MAX = 2 * MAINT_WAIT - 1;
  localparam int WAIT_W = $clog2(WAIT_MAX + 1);
  localparam int SHORT_HELD_MAX = MAINT_WAIT + 2;
  localparam int LONG_HELD_MAX = 2;

  if (DL_BEATS >= (1 << DL_USED_W)) begin : g_dl_check
    $error("mi_rx: i_dl_used is too narrow for DL_BEATS");
  end

  // ===========================================================================
  // Input port
  // ===========================================================================
  logic tready_r;
  logic accept;
  logic one_beat;
  logic port_open_r;
  logic port_one_r;
  logic port_zero_r;
  logic keep_zero;
  logic special;

  // The block port gates ready with the reset in mi_top, so a beat shown in
  // the first reset cycle, before tready_r clears, is refused here as well
  assign o_s_tready = tready_r;
  assign accept     = i_s_tvalid & tready_r & i_rst_n;
  assign one_beat   = i_s_sof & i_s_tlast;
  assign keep_zero  = ~|i_s_tkeep;

  // One-beat frame aborting a one-beat frame, its slot goes three cycles on
  assign special    = accept & port_one_r & one_beat & ~keep_zero;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      port_open_r <= 1'b0;
      port_one_r  <= 1'b0;
      port_zero_r <= 1'b0;
    end else if (accept) begin
      if (i_s_sof) begin
        port_open_r <= ~i_s_tlast;
        port_one_r  <= ~i_s_tlast;
        port_zero_r <= keep_zero;
      end else if (port_open_r) begin
        port_open_r <= ~i_s_tlast;
        port_one_r  <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Input register
  // ===========================================================================
  logic                   in_valid_r;
  logic      [DATA_W-1:0] in_data_r;
  logic      [KEEP_W-1:0] in_keep_r;
  logic                   in_last_r;
  logic                   in_sof_r;
  sideband_t              in_sb_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r <= 1'b0;
      in_last_r  <= 1'b0;
      in_sof_r   <= 1'b0;
    end else begin
      in_valid_r <= accept;
      if (accept) begin
        in_last_r <= i_s_tlast;
        in_sof_r  <= i_s_sof;
      end
    end
  end

  // Data is taken every cycle and qualified by in_valid_r, so the port
  // valid does not reach the enable of a thousand flops
  always_ff @(posedge i_clk) begin
    in_data_r <= i_s_tdata;
    in_keep_r <= i_s_tkeep;
    in_sb_r   <= i_s_sb;
  end

  // ===========================================================================
  // Registers
  // ===========================================================================
  logic [LEN_W-1:0] runt_limit;
  logic [LEN_W-1:0] giant_limit;

  mi_rx_regs u_regs (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_rb_req     (i_rb_req),
      .o_rb_rsp     (o_rb_rsp),
      .o_runt_limit (runt_limit),
      .o_giant_limit(giant_limit)
  );

  // ===========================================================================
  // Frames, slots and delay line
  // ===========================================================================
  logic maint_take;
  logic maint_held;
  logic maint_held_long;
  logic maint_issue;
  logic slot_long;
  logic held_valid;
  logic void_close;
  logic deferred;

  mi_rx_frame u_frame (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_in_valid   (in_valid_r),
      .i_in_data    (in_data_r),
      .i_in_keep    (in_keep_r),
      .i_in_last    (in_last_r),
      .i_in_sof     (in_sof_r),
      .i_in_sb      (in_sb_r),
      .i_runt_limit (runt_limit),
      .i_giant_limit(giant_limit),
      .i_maint_take (maint_take),
      .i_maint      (i_maint),
      .i_maint_long (i_maint_long),
      .i_port_closed(~tready_r),
      .o_maint_held (maint_held),
      .o_maint_long (maint_held_long),
      .o_maint_issue(maint_issue),
      .o_slot       (o_slot),
      .o_slot_long  (slot_long),
      .o_dl_push    (o_dl_push),
      .o_dl_beat    (o_dl_beat),
      .o_events     (o_events),
      .o_held_valid (held_valid),
      .o_void_close (void_close),
      .o_defer      (deferred)
  );

  // ===========================================================================
  // Maintenance handshake
  // ===========================================================================
  // Ready is a registered offer of the one-entry request buffer in
  // mi_rx_frame, so no input reaches o_maint_ready. The buffer places the
  // request in the first free slot cycle. A request held MAINT_WAIT cycles
  // closes the input for a cycle to make that cycle, unless the input is
  // already closed and no deferred slot claims the next one. A long request
  // closes the input from the cycle after it is taken until its slot.
  logic              maint_ready_r;
  logic              maint_held_nxt;
  logic              long_take;
  logic              long_close;
  logic [WAIT_W-1:0] wait_r;
  logic              waiting;
  logic              starve;

  assign o_maint_ready  = maint_ready_r;
  assign maint_take     = i_maint_valid & maint_ready_r;
  assign maint_held_nxt = maint_take | (maint_held & ~maint_issue);
  assign long_take      = maint_take & i_maint_long;
  assign long_close     = long_take | maint_held_long;
  assign waiting        = maint_held & ~maint_issue;
  assign starve         = waiting & (32'(wait_r) >= MAINT_WAIT - 1) & (tready_r | deferred);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      maint_ready_r <= 1'b0;
      wait_r        <= '0;
    end else begin
      maint_ready_r <= ~i_sweep_active & ~maint_held_nxt;
      if (waiting) begin
        wait_r <= (32'(wait_r) == WAIT_MAX) ? wait_r : wait_r + 1'b1;
      end else begin
        wait_r <= '0;
      end
    end
  end

  // ===========================================================================
  // Flow control
  // ===========================================================================
  // Beats still owned here are counted against the delay line as if written
  logic [DL_SUM_W-1:0] dl_claim;
  logic                dl_room;
  logic [CREDIT_W-1:0] frames_r;
  logic [CREDIT_W-1:0] frames_nxt;
  logic                credit_room;
  logic                tready_nxt;

  assign dl_claim = DL_SUM_W'(i_dl_used) + DL_SUM_W'(in_valid_r) + DL_SUM_W'(held_valid) +
      DL_SUM_W'(o_dl_push) + DL_SUM_W'(accept);
  assign dl_room = 32'(dl_claim) < DL_BEATS;

  assign frames_nxt = frames_r + CREDIT_W'(accept & i_s_sof) - CREDIT_W'(i_hrf_pop) -
      CREDIT_W'(void_close);
  assign credit_room = 32'(frames_nxt) < HRF_DEPTH;

  assign tready_nxt = ~i_sweep_active & dl_room & credit_room & ~special & ~long_close & ~starve;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tready_r <= 1'b0;
      frames_r <= '0;
    end else begin
      tready_r <= tready_nxt;
      frames_r <= frames_nxt;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
  logic slot_next;
  logic slot_later;
  logic later_r;
  logic due_r;
  logic due_now_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      later_r   <= 1'b0;
      due_r     <= 1'b0;
      due_now_r <= 1'b0;
    end else begin
      later_r   <= slot_later;
      due_r     <= slot_next | later_r;
      due_now_r <= due_r;
    end
  end

  // Exact slot prediction at the port: which accepted beats issue a slot two
  // or three cycles on
  assign slot_next = accept & (port_one_r ? ~(i_s_tlast & keep_zero) | i_s_sof | ~port_zero_r :
      one_beat & ~keep_zero);
  assign slot_later = special;

  a_slot_timing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_slot.kind == SLOT_FRAME) == due_now_r)
  else $error("mi_rx: frame slot not at RX_LAT after its deciding beat");


  a_credit_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(frames_r) <= HRF_DEPTH)
  else $error("mi_rx: header-result credit count %0d out of range", frames_r);

  a_credit_pop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_hrf_pop |-> frames_r != '0)
  else $error("mi_rx: header-result pop without a frame");

  a_first_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      accept && i_s_sof |-> 32'(frames_r) < HRF_DEPTH)
  else $error("mi_rx: first beat accepted without a header-result credit");

  a_dl_not_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_dl_push |-> 32'(i_dl_used) < DL_BEATS)
  else $error("mi_rx: delay line write while full");

  a_dl_used_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(i_dl_used) <= DL_BEATS)
  else $error("mi_rx: delay line count out of range");

  a_sweep_closed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sweep_active |=> !o_s_tready)
  else $error("mi_rx: input open during the reset sweep");

  a_sweep_no_maint :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sweep_active |=> !o_maint_ready)
  else $error("mi_rx: maintenance offered during the reset sweep");

  // Maintenance handshake
  a_maint_take_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) maint_take |-> !maint_held)
  else $error("mi_rx: maintenance request taken with the buffer full");

  a_maint_offer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_maint_ready == ($past(
      i_rst_n && !i_sweep_active
  ) && !maint_held))
  else $error("mi_rx: maintenance ready not the registered offer of a free buffer");

  a_maint_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) maint_take |=> maint_held)
  else $error("mi_rx: maintenance request not held after it was taken");

  a_maint_issue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      maint_issue |=> o_slot.kind == SLOT_MAINT)
  else $error("mi_rx: maintenance slot missing after its issue");

  a_maint_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_slot.kind == SLOT_MAINT |-> $past(
      maint_issue
  ))
  else $error("mi_rx: maintenance slot without a held request");

  a_maint_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      maint_held |-> 32'(wait_r) <= (maint_held_long ? LONG_HELD_MAX : SHORT_HELD_MAX))
  else $error("mi_rx: maintenance request held %0d cycles", wait_r);

  a_maint_long_closed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) maint_held_long |-> !o_s_tready)
  else $error("mi_rx: input open while a long maintenance request is held");

  a_maint_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) slot_long |-> !o_s_tready && $past(
      !o_s_tready
  ))
  else $error("mi_rx: input open during a long maintenance slot");

endmodule
