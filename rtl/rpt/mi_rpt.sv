// =============================================================================
// mi_rpt.sv : report generator
// =============================================================================

module mi_rpt
  import mi_pkg::*;
  import mi_rpt_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic          [TIME_W-1:0] i_time_ns,
    input  logic                       i_req_valid,
    // The sideband is used for its queue ID only
    /* verilator lint_off UNUSEDSIGNAL */
    input  rpt_req_t                   i_req,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                       i_beat_valid,
    input  logic          [DATA_W-1:0] i_beat,
    output logic                       o_r_tvalid,
    input  logic                       i_r_tready,
    output logic          [DATA_W-1:0] o_r_tdata,
    output logic          [KEEP_W-1:0] o_r_tkeep,
    output logic                       o_r_tlast,
    output logic                       o_r_sof,
    output logic          [COLL_W-1:0] o_r_collector,
    input  logic                       i_rpt_enable,
    input  logic          [      31:0] i_node_id,
    input  rb_req_t                    i_rb_req,
    output rb_rsp_t                    o_rb_rsp,
    output frame_events_t              o_events
);

  localparam int FREE_W = $clog2(RPT_FIFO_BEATS + 1);
  localparam int QUEUE_USED_W = $clog2(RPT_QUEUE_DEPTH + 1);
  localparam int CLONE_USED_W = $clog2(RPT_FIFO_BEATS + 1);
  localparam int TRACK_COUNT_W = $clog2(RPT_TRACK_DEPTH + 1);
  localparam int SUM_W = CLONE_BYTES_W + 1;
  localparam logic [DELTA_W-1:0] DELTA_MAX = '1;

  // ===========================================================================
  // Registers
  // ===========================================================================
  logic          [NUM_COLLECTORS-1:0][           31:0] seq_r;
  rpt_template_t [NUM_COLLECTORS-1:0]                  templates;
  logic          [NUM_COLLECTORS-1:0][     RATE_W-1:0] rate;
  logic          [NUM_COLLECTORS-1:0][TOKEN_INT_W-1:0] burst;

  mi_rpt_regs u_regs (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_rb_req  (i_rb_req),
      .o_rb_rsp  (o_rb_rsp),
      .i_seq     (seq_r),
      .o_template(templates),
      .o_rate    (rate),
      .o_burst   (burst)
  );

  // ===========================================================================
  // Time since the previous cycle
  // ===========================================================================
  // Time that runs backwards adds nothing, and a step above 65,535 ns in one
  // cycle counts as 65,535 ns. Two samples are needed after reset.
  logic [ TIME_W-1:0] time_r;
  logic [ TIME_W-1:0] time_prev_r;
  logic [        1:0] samples_r;
  logic [   TIME_W:0] elapsed;
  logic [DELTA_W-1:0] delta_r;

  assign elapsed = {1'b0, time_r} - {1'b0, time_prev_r};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      samples_r <= '0;
      delta_r   <= '0;
    end else begin
      samples_r <= {samples_r[0], 1'b1};
      if (!samples_r[1] || elapsed[TIME_W]) begin
        delta_r <= '0;
      end else if (elapsed[TIME_W-1:DELTA_W] != '0) begin
        delta_r <= DELTA_MAX;
      end else begin
        delta_r <= elapsed[DELTA_W-1:0];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    time_r      <= i_time_ns;
    time_prev_r <= time_r;
  end

  // ===========================================================================
  // Request stage
  // ===========================================================================
  // The request is registered with its length and beat counts, and admitted
  // in the next cycle, so the bucket and FIFO checks start from registers.
  logic                         staged_valid_r;
  logic                         staged_enable_r;
  rpt_entry_t                   staged_r;
  logic       [RPT_BEATS_W-1:0] staged_beats_r;
  logic       [RPT_BEATS_W-1:0] staged_stream_r;
  logic       [  RPT_LEN_W-1:0] length_sum;
  logic       [      SUM_W-1:0] beats_sum;
  logic       [      SUM_W-1:0] frame_sum;
  logic       [RPT_BEATS_W-1:0] frame_beats;

  assign length_sum = RPT_LEN_W'(RPT_MD_OFF) + RPT_LEN_W'({i_req.md_words, 2'b00}) +
      RPT_LEN_W'(i_req.clone_bytes);
  assign beats_sum = SUM_W'(RPT_MD_OFF + BEAT_BYTES - 1) + SUM_W'({i_req.md_words, 2'b00}) +
      SUM_W'(i_req.clone_bytes);
  assign frame_sum = SUM_W'(BEAT_BYTES - 1) + SUM_W'(i_req.clone_bytes);
  assign frame_beats = RPT_BEATS_W'(frame_sum >> BEAT_SHIFT);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      staged_valid_r <= 1'b0;
    end else begin
      staged_valid_r <= i_req_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_req_valid) begin
      staged_enable_r <= i_rpt_enable;
      staged_r.clone <= i_req.clone;
      staged_r.clone_bytes <= i_req.clone_bytes;
      staged_r.md_words <= i_req.md_words;
      staged_r.md <= i_req.md;
      staged_r.reasons <= i_req.reasons;
      staged_r.collector <= i_req.collector;
      staged_r.qid <= i_req.sb.qid;
      staged_r.frame_len <= i_req.frame_len;
      staged_r.seq <= '0;
      staged_r.node_id <= i_node_id;
      staged_r.length <= RPT_LEN_W'(length_sum);
      staged_r.last_beat <= RPT_BEATS_W'(beats_sum >> BEAT_SHIFT) - 1'b1;
      staged_r.frame_beats <= frame_beats;
      staged_beats_r <= RPT_BEATS_W'(beats_sum >> BEAT_SHIFT);
      staged_stream_r         <= (frame_beats > RPT_BEATS_W'(WIN_BEATS)) ?
          frame_beats - RPT_BEATS_W'(WIN_BEATS) : '0;
    end
  end

  // ===========================================================================
  // Admission
  // ===========================================================================
  // A report needs one token per beat and room for all of its beats in the
  // FIFO, counting the beats of admitted reports not yet built.
  logic          [NUM_COLLECTORS-1:0][TOKEN_INT_W-1:0] tokens;
  logic          [NUM_COLLECTORS-1:0]                  take;
  logic          [        FREE_W-1:0]                  free_r;
  logic                                                queue_ready;
  logic                                                token_ok;
  logic                                                room_ok;
  logic                                                send;
  logic                                                fifo_pop;
  rpt_entry_t                                          entry;
  frame_events_t                                       events_nxt;

  assign token_ok = tokens[staged_r.collector] >= TOKEN_INT_W'(staged_beats_r);
  assign room_ok = free_r >= FREE_W'(staged_beats_r);
  assign send = staged_valid_r && staged_enable_r && token_ok && room_ok && queue_ready;

  always_comb begin
    take = '0;
    take[staged_r.collector] = send;
  end

  for (genvar c = 0; c < NUM_COLLECTORS; c++) begin : g_bucket
    mi_rpt_bucket u_bucket (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_delta      (delta_r),
        .i_rate       (rate[c]),
        .i_burst      (burst[c]),
        .i_take_tokens(staged_beats_r),
        .i_take       (take[c]),
        .o_tokens     (tokens[c])
    );
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_r <= FREE_W'(RPT_FIFO_BEATS);
    end else begin
      free_r <= free_r - (send ? FREE_W'(staged_beats_r) : '0) + FREE_W'(fifo_pop);
    end
  end

  always_comb begin
    entry     = staged_r;
    entry.seq = seq_r[staged_r.collector];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seq_r <= '0;
    end else if (send) begin
      seq_r[staged_r.collector] <= seq_r[staged_r.collector] + 32'd1;
    end
  end

  always_comb begin
    events_nxt = '0;
    events_nxt.rpt_sent = send;
    events_nxt.rpt_drop_off = staged_valid_r && !staged_enable_r;
    events_nxt.rpt_drop_token = staged_valid_r && staged_enable_r && !token_ok;
    events_nxt.rpt_drop_full  = staged_valid_r && staged_enable_r && token_ok &&
        !(room_ok && queue_ready);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_events <= '0;
    end else begin
      o_events <= events_nxt;
    end
  end

  // ===========================================================================
  // Request queue
  // ===========================================================================
  logic                          head_valid;
  logic                          head_ready;
  rpt_entry_t                    head;
  logic       [QUEUE_USED_W-1:0] queue_used;

  mi_fifo_sliced #(
      .DEPTH (RPT_QUEUE_DEPTH),
      .WIDTH ($bits(rpt_entry_t)),
      .SLICES(RPT_FIFO_SLICES)
  ) u_queue (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(send),
      .o_push_ready(queue_ready),
      .i_push_data (entry),
      .o_pop_valid (head_valid),
      .i_pop_ready (head_ready),
      .o_pop_data  (head),
      .o_used      (queue_used)
  );

  // ===========================================================================
  // Clone beats
  // ===========================================================================
  // Every request with beats past the window, admitted or not, waits here
  // for them in order. Beats of a dropped request are discarded.
  logic                             beat_valid_r;
  logic       [         DATA_W-1:0] beat_r;
  rpt_track_t [RPT_TRACK_DEPTH-1:0] track_r;
  logic       [    RPT_TRACK_W-1:0] track_write_r;
  logic       [    RPT_TRACK_W-1:0] track_read_r;
  logic       [  TRACK_COUNT_W-1:0] track_count_r;
  logic       [    RPT_BEATS_W-1:0] track_done_r;
  rpt_track_t                       track_head;
  logic                             track_push;
  logic                             track_beat;
  logic                             track_pop;
  logic                             clone_push;
  logic                             clone_push_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_valid_r <= 1'b0;
    end else begin
      beat_valid_r <= i_beat_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_beat_valid) begin
      beat_r <= i_beat;
    end
  end

  assign track_head = track_r[track_read_r];
  assign track_push = staged_valid_r && (staged_stream_r != '0);
  assign track_beat = beat_valid_r && (track_count_r != '0);
  assign track_pop  = track_beat && (track_done_r + 1'b1 == track_head.beats);
  assign clone_push = track_beat && track_head.admitted;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      track_write_r <= '0;
      track_read_r  <= '0;
      track_count_r <= '0;
      track_done_r  <= '0;
    end else begin
      if (track_push) begin
        track_write_r <= track_write_r + 1'b1;
      end
      if (track_pop) begin
        track_read_r <= track_read_r + 1'b1;
        track_done_r <= '0;
      end else if (track_beat) begin
        track_done_r <= track_done_r + 1'b1;
      end
      track_count_r <= track_count_r + TRACK_COUNT_W'(track_push) - TRACK_COUNT_W'(track_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (track_push) begin
      track_r[track_write_r] <= '{beats: staged_stream_r, admitted: send};
    end
  end

  logic                    clone_valid;
  logic                    clone_ready;
  logic [      DATA_W-1:0] clone_beat;
  logic [CLONE_USED_W-1:0] clone_used;

  mi_fifo_sliced #(
      .DEPTH (RPT_FIFO_BEATS),
      .WIDTH (DATA_W),
      .SLICES(RPT_FIFO_SLICES - 1)
  ) u_clone_queue (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(clone_push),
      .o_push_ready(clone_push_ready),
      .i_push_data (beat_r),
      .o_pop_valid (clone_valid),
      .i_pop_ready (clone_ready),
      .o_pop_data  (clone_beat),
      .o_used      (clone_used)
  );

  // ===========================================================================
  // Report beats
  // ===========================================================================
  logic      built_valid;
  rpt_beat_t built;

  mi_rpt_build u_build (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_valid      (head_valid),
      .i_entry      (head),
      .o_ready      (head_ready),
      .i_clone_valid(clone_valid),
      .i_clone      (clone_beat),
      .o_clone_ready(clone_ready),
      .i_template   (templates),
      .o_valid      (built_valid),
      .o_beat       (built)
  );

  // ===========================================================================
  // Report FIFO
  // ===========================================================================
  logic                   fifo_push_ready;
  logic                   fifo_valid;
  logic                   slice_ready;
  rpt_beat_t              fifo_beat;
  logic      [FREE_W-1:0] fifo_used;

  mi_fifo_sliced #(
      .DEPTH (RPT_FIFO_BEATS),
      .WIDTH ($bits(rpt_beat_t)),
      .SLICES(RPT_FIFO_SLICES)
  ) u_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(built_valid),
      .o_push_ready(fifo_push_ready),
      .i_push_data (built),
      .o_pop_valid (fifo_valid),
      .i_pop_ready (slice_ready),
      .o_pop_data  (fifo_beat),
      .o_used      (fifo_used)
  );

  assign fifo_pop = fifo_valid && slice_ready;

  // ===========================================================================
  // Output slice
  // ===========================================================================
  // The FIFO moves on the slice's registered ready, so i_r_tready only
  // reaches the slice.
  rpt_port_t port_beat;
  rpt_port_t out;

  always_comb begin
    port_beat.data      = fifo_beat.data;
    port_beat.keep      = lanes_below(fifo_beat.bytes);
    port_beat.last      = fifo_beat.last;
    port_beat.sof       = fifo_beat.sof;
    port_beat.collector = fifo_beat.collector;
  end

  mi_skid #(
      .WIDTH($bits(rpt_port_t))
  ) u_out_slice (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(fifo_valid),
      .o_ready(slice_ready),
      .i_data (port_beat),
      .o_valid(o_r_tvalid),
      .i_ready(i_r_tready),
      .o_data (out)
  );

  assign o_r_tdata     = out.data;
  assign o_r_tkeep     = out.keep;
  assign o_r_tlast     = out.last;
  assign o_r_sof       = out.sof;
  assign o_r_collector = out.collector;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  // Beats in the FIFO and those reserved for admitted reports never pass
  // its size, so the builder never finds it full
  a_fifo_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(free_r) <= RPT_FIFO_BEATS && 32'(fifo_used) + 32'(free_r) <= RPT_FIFO_BEATS)
  else $error("mi_rpt: report FIFO beats out of range");

  a_fifo_push :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) built_valid |-> fifo_push_ready)
  else $error("mi_rpt: report beat pushed into a full FIFO");

  a_queue_push :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) send |-> queue_ready)
  else $error("mi_rpt: request pushed into a full queue");

  a_queue_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(queue_used) <= RPT_QUEUE_DEPTH)
  else $error("mi_rpt: request queue count out of range");

  a_track_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      track_push |-> 32'(track_count_r) < RPT_TRACK_DEPTH || track_pop)
  else $error("mi_rpt: more requests waiting for clone beats than the tracker holds");

  a_clone_push :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) clone_push |-> clone_push_ready)
  else $error("mi_rpt: clone beat pushed into a full queue");

  a_clone_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(clone_used) <= RPT_FIFO_BEATS)
  else $error("mi_rpt: clone queue count out of range");

  a_request_formed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_req_valid |-> i_req.md_words <= MD_CNT_W'(MD_MAX_WORDS) &&
      32'(i_req.clone_bytes) <= RPT_CLONE_MAX)
  else $error("mi_rpt: request outside the report sizes");

  a_one_outcome :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) staged_valid_r |=> $onehot(
      {o_events.rpt_sent, o_events.rpt_drop_off, o_events.rpt_drop_token, o_events.rpt_drop_full}
  ))
  else $error("mi_rpt: request without exactly one outcome");

  a_no_request_no_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !staged_valid_r |=> !(o_events.rpt_sent || o_events.rpt_drop_off ||
                            o_events.rpt_drop_token || o_events.rpt_drop_full))
  else $error("mi_rpt: report event without a request");

endmodule
