// =============================================================================
// mi_dep.sv : deparser, header rewrite and span edit
// =============================================================================

module mi_dep
  import mi_pkg::*;
  import mi_dep_pkg::*;
(
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    // Header-result FIFO
    input  logic                           i_hrf_valid,
    input  hrf_entry_t                     i_hrf,
    output logic                           o_hrf_ready,
    // Delay line
    input  logic                           i_dl_valid,
    input  dl_beat_t                       i_dl_beat,
    output logic                           o_dl_ready,
    // Frame out
    output logic                           o_m_tvalid,
    input  logic                           i_m_tready,
    output logic          [    DATA_W-1:0] o_m_tdata,
    output logic          [    KEEP_W-1:0] o_m_tkeep,
    output logic                           o_m_tlast,
    output logic                           o_m_sof,
    output logic          [    PORT_W-1:0] o_m_eg_port,
    output logic          [     QID_W-1:0] o_m_qid,
    output logic                           o_m_err,
    output logic          [KEEP_CNT_W-1:0] o_m_bytes,
    // Report request
    output logic                           o_rpt_valid,
    output rpt_req_t                       o_rpt,
    output logic                           o_rpt_beat_valid,
    output logic          [    DATA_W-1:0] o_rpt_beat,
    output frame_events_t                  o_events
);

  localparam int WIN_USED_W = $clog2(WIN_DEPTH + 1);
  localparam int BODY_USED_W = $clog2(BODY_DEPTH + 1);
  localparam int RES_USED_W = $clog2(RES_DEPTH + 1);

  typedef enum logic [1:0] {
    POS_FIRST,
    POS_SECOND,
    POS_BODY
  } beat_pos_e;

  typedef enum logic [1:0] {
    OUT_FIRST,
    OUT_SECOND,
    OUT_BODY
  } out_phase_e;

  // ===========================================================================
  // Delay line read ahead
  // ===========================================================================
  // Beats are read as soon as their queue has room, so the window of the
  // next frame is taken while the body of the current one is still leaving.
  logic                        fetch_valid_r;
  dl_beat_t                    fetch_beat_r;
  beat_pos_e                   fetch_pos_r;
  beat_pos_e                   next_pos_r;
  logic      [     DATA_W-1:0] first_beat_r;
  logic                        fetch_move;
  logic                        dl_pop;
  logic      [ KEEP_CNT_W-1:0] fetch_bytes;
  logic      [     DATA_W-1:0] fetch_data;

  logic                        win_push;
  logic                        win_push_ready;
  dep_win_t                    win_push_data;
  logic                        win_valid;
  logic                        win_pop;
  dep_win_t                    win;
  logic      [ WIN_USED_W-1:0] win_used;

  logic                        body_push;
  logic                        body_push_ready;
  dep_beat_t                   body_push_data;
  logic                        body_valid;
  logic                        body_pop;
  dep_beat_t                   body;
  logic      [BODY_USED_W-1:0] body_used;

  assign fetch_bytes = fetch_beat_r.last ? keep_count(fetch_beat_r.keep) : KEEP_CNT_W'(BEAT_BYTES);
  assign fetch_data  = fetch_beat_r.data & bytes_of(lanes_below(fetch_bytes));

  always_comb begin
    fetch_move = 1'b0;
    if (fetch_valid_r) begin
      unique case (fetch_pos_r)
        POS_FIRST:  fetch_move = !fetch_beat_r.last || win_push_ready;
        POS_SECOND: fetch_move = win_push_ready;
        default:    fetch_move = body_push_ready;
      endcase
    end
  end

  assign o_dl_ready = !fetch_valid_r || fetch_move;
  assign dl_pop     = i_dl_valid && o_dl_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_valid_r <= 1'b0;
      next_pos_r    <= POS_FIRST;
    end else begin
      if (dl_pop || fetch_move) begin
        fetch_valid_r <= dl_pop;
      end
      if (dl_pop) begin
        if (i_dl_beat.last) begin
          next_pos_r <= POS_FIRST;
        end else if (next_pos_r == POS_FIRST) begin
          next_pos_r <= POS_SECOND;
        end else begin
          next_pos_r <= POS_BODY;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (dl_pop) begin
      fetch_beat_r <= i_dl_beat;
      fetch_pos_r  <= next_pos_r;
    end
    if (fetch_move && fetch_pos_r == POS_FIRST) begin
      first_beat_r <= fetch_data;
    end
  end

  // ===========================================================================
  // Window and body queues
  // ===========================================================================
  always_comb begin
    win_push                 = fetch_move && fetch_pos_r != POS_BODY &&
        (fetch_pos_r == POS_SECOND || fetch_beat_r.last);
    win_push_data.shape.two_beats = fetch_pos_r == POS_SECOND;
    win_push_data.shape.ends = fetch_beat_r.last;
    win_push_data.shape.last_bytes = fetch_bytes;
    win_push_data.shape.late_err = fetch_beat_r.last && fetch_beat_r.late_err;
    if (fetch_pos_r == POS_SECOND) begin
      win_push_data.data = {fetch_data, first_beat_r};
    end else begin
      win_push_data.data = {{DATA_W{1'b0}}, fetch_data};
    end

    body_push               = fetch_move && fetch_pos_r == POS_BODY;
    body_push_data.data     = fetch_data;
    body_push_data.bytes    = fetch_bytes;
    body_push_data.last     = fetch_beat_r.last;
    body_push_data.late_err = fetch_beat_r.last && fetch_beat_r.late_err;
  end

  mi_fifo_sliced #(
      .DEPTH (WIN_DEPTH),
      .WIDTH ($bits(dep_win_t)),
      .SLICES(WIN_SLICES)
  ) u_win_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(win_push),
      .o_push_ready(win_push_ready),
      .i_push_data (win_push_data),
      .o_pop_valid (win_valid),
      .i_pop_ready (win_pop),
      .o_pop_data  (win),
      .o_used      (win_used)
  );

  mi_fifo_sliced #(
      .DEPTH (BODY_DEPTH),
      .WIDTH ($bits(dep_beat_t)),
      .SLICES(BODY_SLICES)
  ) u_body_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(body_push),
      .o_push_ready(body_push_ready),
      .i_push_data (body_push_data),
      .o_pop_valid (body_valid),
      .i_pop_ready (body_pop),
      .o_pop_data  (body),
      .o_used      (body_used)
  );

  // ===========================================================================
  // Header pipeline
  // ===========================================================================
  // An entry goes in with its window once the result FIFO is sure to have
  // room for it, counting the entries still in the pipeline.
  logic     [RES_USED_W-1:0] outstanding_r;
  logic                      credit;
  logic                      launch;
  logic                      res_push;
  dep_res_t                  res_push_data;
  logic                      res_push_ready;
  logic                      res_valid;
  logic                      res_pop;
  dep_res_t                  res;
  logic     [RES_USED_W-1:0] res_used;

  assign credit      = 32'(outstanding_r) < RES_DEPTH;
  assign o_hrf_ready = win_valid && credit;
  assign launch      = i_hrf_valid && o_hrf_ready;
  assign win_pop     = launch;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      outstanding_r <= '0;
    end else begin
      outstanding_r <= outstanding_r + RES_USED_W'(launch) - RES_USED_W'(res_pop);
    end
  end

  mi_dep_hdr u_hdr (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_valid    (launch),
      .i_entry    (i_hrf),
      .i_win      (win),
      .o_valid    (res_push),
      .o_res      (res_push_data),
      .o_rpt_valid(o_rpt_valid),
      .o_rpt      (o_rpt)
  );

  mi_fifo_sliced #(
      .DEPTH (RES_DEPTH),
      .WIDTH ($bits(dep_res_t)),
      .SLICES(RES_SLICES)
  ) u_res_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(res_push),
      .o_push_ready(res_push_ready),
      .i_push_data (res_push_data),
      .o_pop_valid (res_valid),
      .i_pop_ready (res_pop),
      .o_pop_data  (res),
      .o_used      (res_used)
  );

  // ===========================================================================
  // Output sequencing
  // ===========================================================================
  out_phase_e                  phase_r;
  logic                        early_err_r;
  logic                        ins_valid;
  logic                        ins_ready;
  logic                        ins_take;
  logic       [    DATA_W-1:0] ins_data;
  logic       [KEEP_CNT_W-1:0] ins_bytes;
  logic                        ins_last;
  logic                        ins_err;
  logic                        built_valid;
  logic                        built_ready;
  dep_out_t                    built;
  logic       [    KEEP_W-1:0] built_keep;

  dep_shape_t                  res_shape;

  assign res_shape = res.info.shape;

  always_comb begin
    ins_valid = res_valid;
    ins_data  = res.data[BEAT_BYTES-1:0];
    ins_last  = res_shape.ends && !res_shape.two_beats;
    ins_bytes = ins_last ? res_shape.last_bytes : KEEP_CNT_W'(BEAT_BYTES);
    ins_err   = res.info.early_err || (ins_last && res_shape.late_err);
    unique case (phase_r)
      OUT_SECOND: begin
        ins_data  = res.data[WIN_BYTES-1:BEAT_BYTES];
        ins_last  = res_shape.ends;
        ins_bytes = res_shape.ends ? res_shape.last_bytes : KEEP_CNT_W'(BEAT_BYTES);
        ins_err   = res.info.early_err || (res_shape.ends && res_shape.late_err);
      end
      OUT_BODY: begin
        ins_valid = body_valid;
        ins_data  = body.data;
        ins_last  = body.last;
        ins_bytes = body.bytes;
        ins_err   = early_err_r || (body.last && body.late_err);
      end
      default: ;
    endcase
  end

  assign ins_take = ins_valid && ins_ready;
  assign res_pop  = ins_take && (phase_r == OUT_SECOND || (phase_r == OUT_FIRST && !res_shape.two_beats));
  assign body_pop = ins_take && phase_r == OUT_BODY;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r <= OUT_FIRST;
    end else if (ins_take) begin
      unique case (phase_r)
        OUT_FIRST:  phase_r <= res_shape.two_beats ? OUT_SECOND : OUT_FIRST;
        OUT_SECOND: phase_r <= res_shape.ends ? OUT_FIRST : OUT_BODY;
        default:    phase_r <= body.last ? OUT_FIRST : OUT_BODY;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (ins_take && phase_r == OUT_FIRST) begin
      early_err_r <= res.info.early_err;
    end
  end

  // Clone beats
  // The first clone_beats body beats of a frame go to mi_rpt as they are
  // read, before any edit.
  logic [RPT_BEATS_W-1:0] clone_left_r;
  logic                   clone_send;

  assign clone_send = body_pop && clone_left_r != '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clone_left_r     <= '0;
      o_rpt_beat_valid <= 1'b0;
    end else begin
      if (ins_take && phase_r == OUT_FIRST) begin
        clone_left_r <= res.info.clone_beats;
      end else if (clone_send) begin
        clone_left_r <= clone_left_r - 1'b1;
      end
      o_rpt_beat_valid <= clone_send;
    end
  end

  always_ff @(posedge i_clk) begin
    if (clone_send) begin
      o_rpt_beat <= body.data;
    end
  end

  mi_dep_span #(
      .BEAT_BYTES(BEAT_BYTES),
      .WORD_BYTES(MD_WORD_BYTES),
      .MAX_WORDS (MD_MAX_WORDS),
      .SPAN_W    (SHIM_LEN_W),
      .OFF_W     (INS_OFF_W),
      .HEAD_W    (SB_HEAD_W),
      .TAIL_W    (1)
  ) u_span (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (ins_valid),
      .o_ready (ins_ready),
      .i_data  (ins_data),
      .i_bytes (ins_bytes),
      .i_last  (ins_last),
      .i_delete(res.info.span_delete),
      .i_off   (res.info.span_off),
      .i_words (res.info.span_words),
      .i_md    (res.info.md),
      .i_head  ({res.info.eg_port, res.info.qid}),
      .i_tail  (ins_err),
      .o_valid (built_valid),
      .i_ready (built_ready),
      .o_data  (built.data),
      .o_keep  (built_keep),
      .o_first (built.sof),
      .o_last  (built.last),
      .o_head  ({built.eg_port, built.qid}),
      .o_tail  (built.err)
  );

  // The byte count of each beat rides through the slice with it, so the
  // utilization count of mi_tmd takes a register and no adder tree in mi_top.
  assign built.keep  = built_keep;
  assign built.bytes = keep_count(built_keep);

  // ===========================================================================
  // Output slice
  // ===========================================================================
  // The queues above pop on the slice's registered ready, so i_m_tready only
  // reaches the slice.
  dep_out_t out;

  mi_skid #(
      .WIDTH($bits(dep_out_t))
  ) u_out_slice (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(built_valid),
      .o_ready(built_ready),
      .i_data (built),
      .o_valid(o_m_tvalid),
      .i_ready(i_m_tready),
      .o_data (out)
  );

  assign o_m_tdata   = out.data;
  assign o_m_tkeep   = out.keep;
  assign o_m_tlast   = out.last;
  assign o_m_sof     = out.sof;
  assign o_m_eg_port = out.eg_port;
  assign o_m_qid     = out.qid;
  assign o_m_err     = out.err;
  assign o_m_bytes   = out.bytes;

  // ===========================================================================
  // Events
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_events <= '0;
    end else begin
      o_events          <= '0;
      o_events.tx_frame <= o_m_tvalid && i_m_tready && o_m_tlast;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
  logic [TAG_W-1:0] last_tag_r;
  logic             tag_seen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag_seen_r <= 1'b0;
    end else if (launch) begin
      tag_seen_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (launch) begin
      last_tag_r <= i_hrf.meta.tag;
    end
  end

  a_tag_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(launch && tag_seen_r) || i_hrf.meta.tag == last_tag_r + 1'b1)
  else $error("mi_dep: entry tag %0h after %0h", i_hrf.meta.tag, last_tag_r);

  // An entry whose length was final at its slot must meet a frame that ends
  // in its window with that length. The converse does not hold, because an
  // abort or an empty last beat after the second beat ends a frame early.
  logic [LEN_W-1:0] win_len;

  assign win_len = LEN_W'(win.shape.last_bytes) + (win.shape.two_beats ? LEN_W'(BEAT_BYTES) : '0);

  a_entry_pairing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !launch || i_hrf.meta.len_from_ip || i_hrf.meta.len_unknown ||
      (win.shape.ends && i_hrf.meta.frame_len == win_len))
  else $error("mi_dep: entry %0h does not match the frame at the delay line head", i_hrf.meta.tag);

  a_queue_counts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(win_used) <= WIN_DEPTH && 32'(body_used) <= BODY_DEPTH)
  else $error("mi_dep: read-ahead queue count out of range");

  a_res_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !res_push || res_push_ready)
  else $error("mi_dep: result FIFO overflow");

  a_res_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(outstanding_r) <= RES_DEPTH && res_used <= outstanding_r)
  else $error("mi_dep: result credits out of range");

  a_body_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !body_pop || body_valid)
  else $error("mi_dep: body FIFO read while empty");

  a_result_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !res_pop || res_valid)
  else $error("mi_dep: result FIFO read while empty");

  a_window_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !win_pop || win_valid)
  else $error("mi_dep: window FIFO read while empty");

  a_dl_pop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !dl_pop || !fetch_valid_r || fetch_move)
  else $error("mi_dep: delay line beat taken over a waiting one");

  a_dl_keep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(fetch_valid_r && fetch_beat_r.last) || fetch_beat_r.keep != '0)
  else $error("mi_dep: last delay line beat without bytes");

  a_body_pos :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(ins_take && phase_r == OUT_BODY) || body.bytes == KEEP_CNT_W'(BEAT_BYTES) || body.last)
  else $error("mi_dep: short body beat before the last");

  a_beat_bytes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_m_tvalid || o_m_bytes == keep_count(
      o_m_tkeep
  ))
  else $error("mi_dep: beat byte count does not match its keep");

  a_err_on_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_m_tvalid || o_m_tlast || !o_m_err)
  else $error("mi_dep: error flag before the last beat");

  // The checksum stages need six cycles ahead of the result FIFO
  if (HDR_STAGES != 6) begin : g_latency_check
    $error("mi_dep: header pipeline does not match DEP_LAT");
  end

endmodule
