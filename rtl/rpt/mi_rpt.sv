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

  localparam int USED_W = $clog2(RPT_FIFO_DEPTH + 1);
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
  // Admission
  // ===========================================================================
  // One request a cycle. The checks run in the request cycle, so a request
  // right behind another sees its token, sequence number and queue entry.
  logic          [NUM_COLLECTORS-1:0] has_token;
  logic          [NUM_COLLECTORS-1:0] take;
  logic                               queue_ready;
  logic                               token_ok;
  logic                               send;
  rpt_entry_t                         entry;
  frame_events_t                      events_nxt;

  assign token_ok = has_token[i_req.collector];
  assign send = i_req_valid && i_rpt_enable && token_ok && queue_ready;

  always_comb begin
    take = '0;
    take[i_req.collector] = send;
  end

  for (genvar c = 0; c < NUM_COLLECTORS; c++) begin : g_bucket
    mi_rpt_bucket u_bucket (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_delta    (delta_r),
        .i_rate     (rate[c]),
        .i_burst    (burst[c]),
        .i_take     (take[c]),
        .o_has_token(has_token[c])
    );
  end

  always_comb begin
    entry.clone       = i_req.clone[RPT_CLONE_BYTES*8-1:0];
    entry.clone_bytes = i_req.clone_bytes;
    entry.md_words    = i_req.md_words;
    entry.md          = i_req.md;
    entry.reasons     = i_req.reasons[RPT_RSN_W-1:0];
    entry.collector   = i_req.collector;
    entry.qid         = i_req.sb.qid;
    entry.frame_len   = i_req.frame_len;
    entry.seq         = seq_r[i_req.collector];
    entry.node_id     = i_node_id;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seq_r <= '0;
    end else if (send) begin
      seq_r[i_req.collector] <= seq_r[i_req.collector] + 32'd1;
    end
  end

  always_comb begin
    events_nxt                = '0;
    events_nxt.rpt_sent       = send;
    events_nxt.rpt_drop_off   = i_req_valid && !i_rpt_enable;
    events_nxt.rpt_drop_token = i_req_valid && i_rpt_enable && !token_ok;
    events_nxt.rpt_drop_full  = i_req_valid && i_rpt_enable && token_ok && !queue_ready;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_events <= '0;
    end else begin
      o_events <= events_nxt;
    end
  end

  // ===========================================================================
  // Report queue
  // ===========================================================================
  logic                    head_valid;
  logic                    head_ready;
  rpt_entry_t              head;
  logic       [USED_W-1:0] used;

  mi_fifo_sliced #(
      .DEPTH (RPT_FIFO_DEPTH),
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
      .o_used      (used)
  );

  // ===========================================================================
  // Report frames
  // ===========================================================================
  rpt_beat_t built;
  logic      built_valid;
  logic      built_ready;

  mi_rpt_build u_build (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_valid      (head_valid),
      .i_entry      (head),
      .o_ready      (head_ready),
      .i_template   (templates),
      .o_r_tvalid   (built_valid),
      .i_r_tready   (built_ready),
      .o_r_tdata    (built.data),
      .o_r_tkeep    (built.keep),
      .o_r_tlast    (built.last),
      .o_r_sof      (built.sof),
      .o_r_collector(built.collector)
  );

  // ===========================================================================
  // Output slice
  // ===========================================================================
  // The builder and the queue move on the slice's registered ready, so
  // i_r_tready only reaches the slice.
  rpt_beat_t out;

  mi_skid #(
      .WIDTH($bits(rpt_beat_t))
  ) u_out_slice (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(built_valid),
      .o_ready(built_ready),
      .i_data (built),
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
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) send |-> queue_ready)
  else $error("mi_rpt: report pushed into a full queue");

  a_queue_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(used) <= RPT_FIFO_DEPTH)
  else $error("mi_rpt: report queue count out of range");

  a_one_outcome :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_req_valid |=> $onehot(
      {o_events.rpt_sent, o_events.rpt_drop_off, o_events.rpt_drop_token, o_events.rpt_drop_full}
  ))
  else $error("mi_rpt: request without exactly one outcome");

  a_no_request_no_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_req_valid |=> !(o_events.rpt_sent || o_events.rpt_drop_off ||
                         o_events.rpt_drop_token || o_events.rpt_drop_full))
  else $error("mi_rpt: report event without a request");

endmodule
