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
    // Block FIFO
    input  logic                           i_blk_valid,
    input  block_info_t                    i_blk,
    output logic                           o_blk_ready,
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
  localparam int BLK_USED_W = $clog2(BLK_DEPTH + 1);
  localparam int DUE_W = $clog2(CLONE_DUE_MAX + 1);

  // Beats past the window up to the end of the longest block
  localparam int BLOCK_END_MAX = WIN_BYTES - 2 + BLOCK_MAX_BYTES;
  localparam int BLOCK_BODY_BEATS = (BLOCK_END_MAX + BEAT_BYTES - 1) / BEAT_BYTES - WIN_BEATS;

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
  // A first beat is read together with its frame's block entry. The window
  // is held until the beat that holds the last byte of the block has been
  // read, so that the block sum is known when the window's result is built.
  // Beats past the window that lie wholly inside the block, other than the
  // frame's last, go to the block queue, so that a stripped frame's span
  // edit never reads them. The first body beat that still holds block bytes
  // is also copied there, for the clone stream.
  logic                         fetch_valid_r;
  dl_beat_t                     fetch_beat_r;
  beat_pos_e                    fetch_pos_r;
  beat_pos_e                    next_pos_r;
  logic       [     DATA_W-1:0] first_beat_r;
  logic       [     DATA_W-1:0] second_beat_r;
  dep_shape_t                   win_shape_r;
  logic                         win_pending_r;
  logic       [      TAG_W-1:0] blk_tag_r;
  logic                         fetch_move;
  logic                         dl_pop;
  logic                         first_pop;
  logic       [ KEEP_CNT_W-1:0] fetch_bytes;
  logic       [     DATA_W-1:0] fetch_data;
  dep_shape_t                   fetch_shape;

  // Block bytes from the start of a beat, down to zero past the block end
  logic       [BLOCK_END_W-1:0] pop_remain;
  logic       [BLOCK_END_W-1:0] remain_next_r;
  logic       [BLOCK_END_W-1:0] fetch_remain_r;
  logic                         fetch_ends_r;
  logic                         close;
  logic                         summed;

  logic                         win_push;
  logic                         win_push_ready;
  window_t                      win_push_window;
  dep_shape_t                   win_push_shape;
  logic                         win_push_cut;
  logic       [ WIN_HEAD_W-1:0] win_push_head;
  logic                         win_push_deep;
  logic                         win_head_deep;
  logic                         win_head_valid;
  logic       [ WIN_HEAD_W-1:0] win_head;
  logic                         win_valid;
  logic                         win_pop;
  dep_win_t                     win;
  logic       [ WIN_USED_W-1:0] win_used;

  logic                         to_blk;
  logic                         blk_copy;
  logic                         blk_push;
  logic                         blk_push_ready;
  logic       [BLK_BEATS_W-1:0] blk_count_r;
  logic       [BLK_BEATS_W-1:0] win_push_blk_beats;
  logic                         win_push_blk_copy;
  logic                         blk_valid;
  logic                         blk_pop;
  dep_beat_t                    blk;
  logic       [ BLK_USED_W-1:0] blk_used;

  logic                         body_push;
  logic                         body_push_ready;
  dep_beat_t                    body_push_data;
  logic                         body_valid;
  logic                         body_pop;
  dep_beat_t                    body;
  logic       [BODY_USED_W-1:0] body_used;

  assign fetch_bytes = fetch_beat_r.last ? keep_count(fetch_beat_r.keep) : KEEP_CNT_W'(BEAT_BYTES);
  assign fetch_data  = fetch_beat_r.data & bytes_of(lanes_below(fetch_bytes));

  // The block FIFO is read through a register slice, so that its valid
  // reaches o_dl_ready from a register and its ready is a register.
  logic        blk_head_valid;
  block_info_t blk_head;

  mi_skid #(
      .WIDTH($bits(block_info_t))
  ) u_blk_slice (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_blk_valid),
      .o_ready(o_blk_ready),
      .i_data (i_blk),
      .o_valid(blk_head_valid),
      .i_ready(first_pop),
      .o_data (blk_head)
  );

  // The frame's block end comes with its first beat
  always_comb begin
    pop_remain = remain_next_r;
    if (next_pos_r == POS_FIRST) begin
      pop_remain = '0;
      if (blk_head.found) begin
        pop_remain = BLOCK_END_W'(blk_head.shim_off) + BLOCK_END_W'({blk_head.shim_len, 2'b00});
      end
    end
  end

  // The window goes into its queue with the beat that holds the block end,
  // or with the frame's last beat if that comes first, never before the
  // second beat
  always_comb begin
    unique case (fetch_pos_r)
      POS_FIRST:  close = fetch_beat_r.last;
      POS_SECOND: close = fetch_beat_r.last || fetch_ends_r;
      default:    close = win_pending_r && (fetch_beat_r.last || fetch_ends_r);
    endcase
  end

  always_comb begin
    fetch_move = 1'b0;
    if (fetch_valid_r) begin
      unique case (fetch_pos_r)
        POS_FIRST:  fetch_move = !close || win_push_ready;
        POS_SECOND: fetch_move = !close || win_push_ready;
        default: begin
          fetch_move = (to_blk ? blk_push_ready : body_push_ready && (!blk_copy || blk_push_ready)) &&
            (!close || win_push_ready);
        end
      endcase
    end
  end

  assign o_dl_ready  = (!fetch_valid_r || fetch_move) && (next_pos_r != POS_FIRST || blk_head_valid);
  assign dl_pop      = i_dl_valid && o_dl_ready;
  assign first_pop   = dl_pop && next_pos_r == POS_FIRST;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_valid_r <= 1'b0;
      next_pos_r    <= POS_FIRST;
      win_pending_r <= 1'b0;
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
      if (fetch_move && fetch_pos_r == POS_SECOND && !close) begin
        win_pending_r <= 1'b1;
      end else if (win_push) begin
        win_pending_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (dl_pop) begin
      fetch_beat_r   <= i_dl_beat;
      fetch_pos_r    <= next_pos_r;
      fetch_remain_r <= pop_remain;
      fetch_ends_r   <= 32'(pop_remain) <= BEAT_BYTES;
      remain_next_r  <= (32'(pop_remain) > BEAT_BYTES) ? pop_remain - BLOCK_END_W'(BEAT_BYTES) : '0;
    end
    if (first_pop) begin
      blk_tag_r <= blk_head.tag;
    end
    if (fetch_move && fetch_pos_r == POS_FIRST) begin
      first_beat_r <= fetch_data;
    end
    if (fetch_move && fetch_pos_r == POS_SECOND) begin
      second_beat_r <= fetch_data;
    end
    if (fetch_move && fetch_pos_r != POS_BODY) begin
      win_shape_r <= fetch_shape;
      blk_count_r <= '0;
    end else if (fetch_move && to_blk) begin
      blk_count_r <= blk_count_r + 1'b1;
    end
  end

  // ===========================================================================
  // Window and body queues
  // ===========================================================================
  always_comb begin
    fetch_shape.two_beats  = fetch_pos_r == POS_SECOND;
    fetch_shape.ends       = fetch_beat_r.last;
    fetch_shape.last_bytes = fetch_bytes;
    fetch_shape.late_err   = fetch_beat_r.last && fetch_beat_r.late_err;

    win_push               = fetch_move && close;
    win_push_deep          = fetch_pos_r == POS_BODY;
    win_push_shape         = (fetch_pos_r == POS_BODY) ? win_shape_r : fetch_shape;
    win_push_cut           = fetch_beat_r.last && fetch_remain_r > BLOCK_END_W'(fetch_bytes);
    unique case (fetch_pos_r)
      POS_FIRST:  win_push_window = {{DATA_W{1'b0}}, fetch_data};
      POS_SECOND: win_push_window = {fetch_data, first_beat_r};
      default:    win_push_window = {second_beat_r, first_beat_r};
    endcase

    blk_push           = fetch_move && fetch_pos_r == POS_BODY && (to_blk || blk_copy);
    win_push_blk_beats = '0;
    win_push_blk_copy  = 1'b0;
    if (fetch_pos_r == POS_BODY) begin
      win_push_blk_beats = blk_count_r + BLK_BEATS_W'(to_blk);
      win_push_blk_copy  = blk_copy;
    end

    body_push               = fetch_move && fetch_pos_r == POS_BODY && !to_blk;
    body_push_data.data     = fetch_data;
    body_push_data.bytes    = fetch_bytes;
    body_push_data.last     = fetch_beat_r.last;
    body_push_data.late_err = fetch_beat_r.last && fetch_beat_r.late_err;
  end

  assign to_blk = 32'(fetch_remain_r) >= BEAT_BYTES && !fetch_beat_r.last;
  assign blk_copy = !to_blk && fetch_remain_r != '0;

  // Window fields other than the block sum, in the field order of
  // dep_win_t. A window that waited for beats past the window (deep) takes
  // its sum from its own queue, and every other window has none, so only
  // deep windows wait for the sum pipeline.
  assign win_push_head = {
    win_push_window, win_push_shape, win_push_cut, win_push_blk_beats, win_push_blk_copy, blk_tag_r
  };

  mi_fifo_sliced #(
      .DEPTH (WIN_DEPTH),
      .WIDTH (WIN_HEAD_W + 1),
      .SLICES(WIN_SLICES)
  ) u_win_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(win_push),
      .o_push_ready(win_push_ready),
      .i_push_data ({win_push_head, win_push_deep}),
      .o_pop_valid (win_head_valid),
      .i_pop_ready (win_pop),
      .o_pop_data  ({win_head, win_head_deep}),
      .o_used      (win_used)
  );

  mi_fifo_sliced #(
      .DEPTH (BLK_DEPTH),
      .WIDTH ($bits(dep_beat_t)),
      .SLICES(BLK_SLICES)
  ) u_blk_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(blk_push),
      .o_push_ready(blk_push_ready),
      .i_push_data (body_push_data),
      .o_pop_valid (blk_valid),
      .i_pop_ready (blk_pop),
      .o_pop_data  (blk),
      .o_used      (blk_used)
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
  // Block sum
  // ===========================================================================
  // Halfwords of a body beat below the block end, then a carry-save tree,
  // then the carry-propagate add, then the per-frame accumulator. The stages
  // never stall, so the sum of every deep window reaches the sum queue three
  // cycles after the window entered the window queue, in the same order.
  logic [BEAT_HALVES-1:0]             sum_mask;
  logic [BEAT_HALVES-1:0][HALF_W-1:0] fetch_halves;

  logic                               p1_add_r;
  logic                               p1_close_r;
  logic [BEAT_HALVES-1:0][HALF_W-1:0] p1_halves_r;
  logic [     HALF_W-1:0]             p1_sum;
  logic [     HALF_W-1:0]             p1_carry;

  logic                               p2_add_r;
  logic                               p2_close_r;
  logic [     HALF_W-1:0]             p2_sum_r;
  logic [     HALF_W-1:0]             p2_carry_r;

  logic                               p3_add_r;
  logic                               p3_close_r;
  logic [     HALF_W-1:0]             p3_beat_r;

  logic [     HALF_W-1:0]             acc_r;
  logic [     HALF_W-1:0]             acc_total;

  logic                               sum_push;
  logic                               sum_push_ready;
  logic                               sum_valid;
  logic [     HALF_W-1:0]             sum_head;
  logic [ WIN_USED_W-1:0]             sum_used;

  assign summed = fetch_move && fetch_pos_r == POS_BODY && fetch_remain_r != '0;

  always_comb begin
    for (int h = 0; h < BEAT_HALVES; h++) begin
      sum_mask[h]     = 32'(fetch_remain_r) > 2 * h;
      fetch_halves[h] = sum_mask[h] ? {fetch_data[16*h+:8], fetch_data[16*h+8+:8]} : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p1_add_r   <= 1'b0;
      p1_close_r <= 1'b0;
      p2_add_r   <= 1'b0;
      p2_close_r <= 1'b0;
      p3_add_r   <= 1'b0;
      p3_close_r <= 1'b0;
      acc_r      <= '0;
    end else begin
      p1_add_r   <= summed;
      p1_close_r <= win_push && win_push_deep;
      p2_add_r   <= p1_add_r;
      p2_close_r <= p1_close_r;
      p3_add_r   <= p2_add_r;
      p3_close_r <= p2_close_r;
      if (p3_close_r) begin
        acc_r <= '0;
      end else if (p3_add_r) begin
        acc_r <= acc_total;
      end
    end
  end

  mi_csa #(
      .TERMS(BEAT_HALVES)
  ) u_beat_csa (
      .i_terms(p1_halves_r),
      .o_sum  (p1_sum),
      .o_carry(p1_carry)
  );

  always_ff @(posedge i_clk) begin
    if (summed) begin
      p1_halves_r <= fetch_halves;
    end
    if (p1_add_r) begin
      p2_sum_r   <= p1_sum;
      p2_carry_r <= p1_carry;
    end
    if (p2_add_r) begin
      p3_beat_r <= add_ones(p2_sum_r, p2_carry_r);
    end
  end

  assign acc_total = add_ones(acc_r, p3_add_r ? p3_beat_r : '0);
  assign sum_push  = p3_close_r;

  mi_fifo_dw #(
      .DEPTH(WIN_DEPTH),
      .WIDTH(HALF_W)
  ) u_sum_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(sum_push),
      .o_push_ready(sum_push_ready),
      .i_push_data (acc_total),
      .o_pop_valid (sum_valid),
      .i_pop_ready (win_pop && win_head_deep),
      .o_pop_data  (sum_head),
      .o_used      (sum_used)
  );

  assign win_valid = win_head_valid && (!win_head_deep || sum_valid);
  assign win       = {win_head, win_head_deep ? sum_head : HALF_W'(0)};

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

  logic                      sink_strip;
  logic                      sink_err;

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
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_valid     (launch),
      .i_entry     (i_hrf),
      .i_win       (win),
      .o_valid     (res_push),
      .o_res       (res_push_data),
      .o_rpt_valid (o_rpt_valid),
      .o_rpt       (o_rpt),
      .o_sink_strip(sink_strip),
      .o_sink_err  (sink_err)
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
  // Block queue commands
  // ===========================================================================
  // Every frame with block queue entries leaves a command one cycle after its
  // launch, when the header pipeline has decided whether it is stripped. The
  // head command owns the head of the block queue. A stripped frame's entries
  // go to the clone stream as they reach the head, whether or not the span
  // edit has started the frame. Any other frame's block beats are read by the
  // span edit, and its copy is dropped behind them.
  logic                       launch_r;
  logic     [BLK_BEATS_W-1:0] launch_beats_r;
  logic                       launch_copy_r;
  logic                       cmd_push;
  logic                       cmd_push_ready;
  blk_cmd_t                   cmd_push_data;
  logic                       cmd_valid;
  logic                       cmd_pop;
  blk_cmd_t                   cmd;
  logic     [ BLK_USED_W-1:0] cmd_used;
  logic     [ BLK_USED_W-1:0] cmd_taken_r;
  logic     [ BLK_USED_W-1:0] cmd_total;
  logic                       blk_span_pop;
  logic                       blk_own_pop;
  logic                       span_blk_ok;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      launch_r <= 1'b0;
    end else begin
      launch_r <= launch;
    end
  end

  always_ff @(posedge i_clk) begin
    if (launch) begin
      launch_beats_r <= win.blk_beats;
      launch_copy_r  <= win.blk_copy;
    end
  end

  always_comb begin
    cmd_push            = launch_r && (launch_beats_r != '0 || launch_copy_r);
    cmd_push_data.strip = sink_strip;
    cmd_push_data.clone = sink_strip && o_rpt_valid;
    cmd_push_data.beats = launch_beats_r;
    cmd_push_data.copy  = launch_copy_r;
  end

  mi_fifo_dw #(
      .DEPTH(BLK_DEPTH),
      .WIDTH($bits(blk_cmd_t))
  ) u_cmd_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(cmd_push),
      .o_push_ready(cmd_push_ready),
      .i_push_data (cmd_push_data),
      .o_pop_valid (cmd_valid),
      .i_pop_ready (cmd_pop),
      .o_pop_data  (cmd),
      .o_used      (cmd_used)
  );

  assign cmd_total = BLK_USED_W'(cmd.beats) + BLK_USED_W'(cmd.copy);
  assign span_blk_ok = cmd_valid && !cmd.strip && cmd_taken_r < BLK_USED_W'(cmd.beats);
  assign blk_own_pop = cmd_valid && blk_valid && (cmd.strip || cmd_taken_r >= BLK_USED_W'(cmd.beats));
  assign blk_pop = blk_span_pop || blk_own_pop;
  assign cmd_pop = blk_pop && cmd_taken_r == cmd_total - 1'b1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmd_taken_r <= '0;
    end else if (cmd_pop) begin
      cmd_taken_r <= '0;
    end else if (blk_pop) begin
      cmd_taken_r <= cmd_taken_r + 1'b1;
    end
  end

  // Clone beats
  // Beats 2 up to the one that holds the block end, as received
  logic clone_send;

  assign clone_send = blk_own_pop && cmd.clone;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_rpt_beat_valid <= 1'b0;
    end else begin
      o_rpt_beat_valid <= clone_send;
    end
  end

  always_ff @(posedge i_clk) begin
    if (clone_send) begin
      o_rpt_beat <= blk.data;
    end
  end

  // ===========================================================================
  // Output sequencing
  // ===========================================================================
  out_phase_e                   phase_r;
  logic                         early_err_r;
  logic                         ins_valid;
  logic                         ins_ready;
  logic                         ins_take;
  logic       [     DATA_W-1:0] ins_data;
  logic       [ KEEP_CNT_W-1:0] ins_bytes;
  logic                         ins_last;
  logic                         ins_err;
  logic                         built_valid;
  logic                         built_ready;
  dep_out_t                     built;
  logic       [     KEEP_W-1:0] built_keep;

  dep_shape_t                   res_shape;
  logic       [BLK_BEATS_W-1:0] span_blk_left_r;
  dep_beat_t                    stream;

  assign res_shape = res.info.shape;
  assign stream    = span_blk_left_r != '0 ? blk : body;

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
        ins_valid = span_blk_left_r != '0 ? blk_valid && span_blk_ok : body_valid;
        ins_data  = stream.data;
        ins_last  = stream.last;
        ins_bytes = stream.bytes;
        ins_err   = early_err_r || (stream.last && stream.late_err);
      end
      default: ;
    endcase
  end

  assign ins_take = ins_valid && ins_ready;
  assign res_pop  = ins_take && (phase_r == OUT_SECOND ||
      (phase_r == OUT_FIRST && (!res_shape.two_beats || res.info.skip_second)));
  assign body_pop = ins_take && phase_r == OUT_BODY && span_blk_left_r == '0;
  assign blk_span_pop = ins_take && phase_r == OUT_BODY && span_blk_left_r != '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r <= OUT_FIRST;
    end else if (ins_take) begin
      unique case (phase_r)
        OUT_FIRST: begin
          phase_r <= OUT_FIRST;
          if (res_shape.two_beats) begin
            phase_r <= res.info.skip_second ? OUT_BODY : OUT_SECOND;
          end
        end
        OUT_SECOND: phase_r <= res_shape.ends ? OUT_FIRST : OUT_BODY;
        default:    phase_r <= stream.last ? OUT_FIRST : OUT_BODY;
      endcase
    end
  end

  // A stripped frame's block beats never reach the span edit
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      span_blk_left_r <= '0;
    end else if (ins_take && phase_r == OUT_FIRST) begin
      span_blk_left_r <= res.info.span_delete ? '0 : res.info.blk_beats;
    end else if (blk_span_pop) begin
      span_blk_left_r <= span_blk_left_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ins_take && phase_r == OUT_FIRST) begin
      early_err_r <= res.info.early_err;
    end
  end

  // The beats wholly inside a stripped frame's block, the second window beat
  // among them, are not in its stream, so its span is shorter by a beat for
  // each of them.
  logic [SHIM_LEN_W-1:0] span_words;
  logic [BLK_USED_W-1:0] span_skipped;

  assign span_skipped = BLK_USED_W'(res.info.blk_beats) + BLK_USED_W'(res.info.skip_second);
  assign span_words = res.info.span_words - (res.info.span_delete ?
      SHIM_LEN_W'(span_skipped) << $clog2(
      BEAT_BYTES / MD_WORD_BYTES
  ) : '0);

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
      .i_words (span_words),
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
      o_events            <= '0;
      o_events.tx_frame   <= o_m_tvalid && i_m_tready && o_m_tlast;
      o_events.sink_strip <= sink_strip;
      o_events.sink_err   <= sink_err;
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
      32'(win_used) <= WIN_DEPTH && 32'(body_used) <= BODY_DEPTH && 32'(blk_used) <= BLK_DEPTH)
  else $error("mi_dep: read-ahead queue count out of range");

  // Read-ahead and block sums
  a_block_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !first_pop || blk_head_valid)
  else $error("mi_dep: first beat read without its block entry");

  a_sum_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !sum_push || sum_push_ready)
  else $error("mi_dep: block sum queue overflow");

  a_sum_behind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sum_used <= win_used)
  else $error("mi_dep: block sum without its window");

  a_sum_in_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !summed || win_pending_r)
  else $error("mi_dep: block words summed after the window left");

  // The window of a frame waits for at most the block queue entries of its
  // own block, and the block queue holds them. Every other entry belongs to
  // an earlier frame, whose window is already in the window queue and whose
  // entries leave without this frame, so the read-ahead never deadlocks. No
  // body beat goes into the body queue while a window is held.
  logic [BLK_USED_W-1:0] pending_blk_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_blk_r <= '0;
    end else if (win_push) begin
      pending_blk_r <= '0;
    end else if (blk_push && win_pending_r) begin
      pending_blk_r <= pending_blk_r + 1'b1;
    end
  end

  a_pending_blk :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(pending_blk_r) < BLK_DEPTH && pending_blk_r <= blk_used &&
      !(body_push && win_pending_r && !win_push))
  else $error("mi_dep: %0d block beats ahead of a held window", pending_blk_r);

  // Block queue commands
  // A command leaves with the last of its entries, so there are never more
  // commands than entries
  a_cmd_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!cmd_push || cmd_push_ready) && cmd_used <= blk_used)
  else $error("mi_dep: %0d block commands for %0d entries", cmd_used, blk_used);

  a_cmd_beats :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !cmd_valid || (cmd_total != '0 && cmd_taken_r < cmd_total))
  else $error("mi_dep: block command count out of range");

  a_blk_span_pop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !blk_span_pop || (blk_valid && span_blk_ok))
  else $error("mi_dep: span edit read a block beat that is not its own");

  a_blk_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !blk_pop || blk_valid)
  else $error("mi_dep: block FIFO read while empty");

  // Every request with clone beats due holds an entry in the block queue
  // until its last beat is sent, so no more than BLK_DEPTH are ever due.
  logic [DUE_W-1:0] due_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      due_r <= '0;
    end else begin
      due_r <= due_r + DUE_W'(cmd_push && cmd_push_data.clone) - DUE_W'(cmd_pop && cmd.clone);
    end
  end

  a_clone_due :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(due_r) <= CLONE_DUE_MAX)
  else $error("mi_dep: %0d requests with clone beats due", due_r);

  a_clone_beats :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(ins_take && phase_r == OUT_FIRST && res.info.span_delete && res.info.clone_beats != '0) ||
      32'(res.info.clone_beats) == 32'(res.info.blk_beats) + 32'(res.info.blk_copy))
  else
    $error(
        "mi_dep: %0d clone beats for %0d block queue entries",
        res.info.clone_beats,
        res.info.blk_beats + res.info.blk_copy
    );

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
      !(ins_take && phase_r == OUT_BODY) || stream.bytes == KEEP_CNT_W'(BEAT_BYTES) || stream.last)
  else $error("mi_dep: short body beat before the last");

  a_beat_bytes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_m_tvalid || o_m_bytes == keep_count(
      o_m_tkeep
  ))
  else $error("mi_dep: beat byte count does not match its keep");

  a_err_on_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_m_tvalid || o_m_tlast || !o_m_err)
  else $error("mi_dep: error flag before the last beat");

  if (BLK_DEPTH < BLOCK_BODY_BEATS || BLK_DEPTH > CLONE_DUE_MAX) begin : g_blk_depth_check
    $error("mi_dep: block queue must hold the longest block and no more due requests than mi_rpt");
  end

  // The checksum stages need six cycles ahead of the result FIFO
  if (HDR_STAGES != 6) begin : g_latency_check
    $error("mi_dep: header pipeline does not match DEP_LAT");
  end

endmodule
