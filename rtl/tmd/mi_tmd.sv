// =============================================================================
// mi_tmd.sv : telemetry metadata unit
// =============================================================================

module mi_tmd
  import mi_pkg::*;
  import mi_tmd_pkg::*;
(
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    // Egress time words carry bits 47:0 only
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic          [    TIME_W-1:0] i_time_ns,
    /* verilator lint_on UNUSEDSIGNAL */
    input  hp_slot_t                       i_slot,
    output hp_slot_t                       o_slot,
    output tel_result_t                    o_tel,
    input  rb_req_t                        i_rb_req,
    output rb_rsp_t                        o_rb_rsp,
    output logic          [    WORD_W-1:0] o_node_id,
    output logic          [NUM_LPORTS-1:0] o_sink_ports,
    input  logic                           i_tx_beat,
    input  logic          [   LPORT_W-1:0] i_tx_lport,
    input  logic          [KEEP_CNT_W-1:0] i_tx_bytes,
    output frame_events_t                  o_events
);

  // Pipeline stages after the input edge
  localparam int ST_READ = 0;
  localparam int ST_UPDATE = 1;
  localparam int ST_PACK = 2;
  localparam int ST_RESULT = 3;
  localparam int ST_OUT = TMD_LAT - 1;

  // ===========================================================================
  // Registers
  // ===========================================================================
  tmd_regs_t regs;

  mi_tmd_regs u_regs (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_rb_req(i_rb_req),
      .o_rb_rsp(o_rb_rsp),
      .o_regs  (regs)
  );

  assign o_node_id    = regs.node_id;
  assign o_sink_ports = regs.sink_ports;

  // ===========================================================================
  // Input classification
  // ===========================================================================
  logic                frame_in;
  logic                skip_in;
  logic                eligible_in;
  logic [BITMAP_W-1:0] frame_bitmap;
  logic [MD_CNT_W-1:0] frame_words;
  logic [BITMAP_W-1:0] md_bitmap_in;

  assign frame_in = (i_slot.kind == SLOT_FRAME);
  assign skip_in = (i_slot.meta.rx != '0) || i_slot.meta.prs.truncated || i_slot.meta.prs.parse_err;
  assign eligible_in = frame_in && !skip_in && i_slot.meta.prs.shim_found &&
      (i_slot.meta.shim[SHIM_TYPE_LSB+:SHIM_TYPE_W] == SHIM_TYPE_W'(SHIM_TYPE_MD)) &&
      (i_slot.meta.tel0[TEL_VER_LSB+:TEL_VER_W] == TEL_VER_W'(TEL_VERSION)) &&
      !i_slot.ctrl.ins_disable;
  assign frame_bitmap = i_slot.meta.tel1[BITMAP_LSB+:BITMAP_W];

  // Bits 11 and 10 give two words each
  always_comb begin
    frame_words = MD_CNT_W'(frame_bitmap[BM_IG_TS]) + MD_CNT_W'(frame_bitmap[BM_EG_TS]);
    for (int b = BM_USER; b <= BM_NODE_ID; b++) begin
      frame_words = frame_words + MD_CNT_W'(frame_bitmap[b]);
    end
  end

  assign md_bitmap_in = eligible_in ? frame_bitmap : regs.report_bitmap;

  // ===========================================================================
  // Slot delay line
  // ===========================================================================
  // Only the slot kind is reset. The other fields are carried as data.
  slot_kind_e [TMD_LAT-1:0] kind_r;
  hp_slot_t   [TMD_LAT-1:0] slot_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      kind_r <= {TMD_LAT{SLOT_EMPTY}};
    end else begin
      kind_r[0] <= i_slot.kind;
      for (int s = 1; s < TMD_LAT; s++) begin
        kind_r[s] <= kind_r[s-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    slot_r[0] <= i_slot;
    for (int s = 1; s < TMD_LAT; s++) begin
      slot_r[s] <= slot_r[s-1];
    end
  end

  // ===========================================================================
  // Read stage
  // ===========================================================================
  // i_time_ns is sampled at the edge that captures the slot.
  logic [    TS_W-1:0] egress_time_r;
  logic                frame_read_r;
  logic                skip_read_r;
  logic                eligible_read_r;
  logic [MD_CNT_W-1:0] words_read_r;
  logic [BITMAP_W-1:0] md_bitmap_read_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frame_read_r    <= 1'b0;
      eligible_read_r <= 1'b0;
    end else begin
      frame_read_r    <= frame_in;
      eligible_read_r <= eligible_in;
    end
  end

  always_ff @(posedge i_clk) begin
    egress_time_r    <= i_time_ns[TS_W-1:0];
    skip_read_r      <= skip_in;
    words_read_r     <= frame_words;
    md_bitmap_read_r <= md_bitmap_in;
  end

  logic [LAT_W-1:0] latency;

  // The wide output is for the 33-bit thresholds of the flow watch
  /* verilator lint_off PINCONNECTEMPTY */
  mi_hop_latency u_latency (
      .i_egress_time (egress_time_r),
      .i_ig_ts       (slot_r[ST_READ].meta.sb.ig_ts),
      .o_latency     (latency),
      .o_latency_wide()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  logic [AVG_W-1:0] qavg;

  mi_tmd_qavg u_qavg (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_update (frame_read_r && !skip_read_r),
      .i_qid    (slot_r[ST_READ].meta.sb.qid),
      .i_depth  (slot_r[ST_READ].meta.sb.deq_depth),
      .i_k      (regs.qavg_k),
      .o_average(qavg)
  );

  // Port averages are read one stage later than the others
  logic [WORD_W-1:0] util_word;

  mi_tmd_util u_util (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_tx_beat  (i_tx_beat),
      .i_tx_lport (i_tx_lport),
      .i_tx_bytes (i_tx_bytes),
      .i_interval (regs.util_interval),
      .i_k        (regs.util_k),
      .i_lport    (slot_r[ST_UPDATE].meta.sb.eg_port[LPORT_W-1:0]),
      .o_util_word(util_word)
  );

  tel_decision_t decision;

  mi_tmd_decide u_decide (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_eligible   (eligible_read_r),
      .i_sink       (slot_r[ST_READ].ctrl.sink),
      .i_words      (words_read_r),
      .i_shim       (slot_r[ST_READ].meta.shim),
      .i_tel0       (slot_r[ST_READ].meta.tel0),
      .i_shim_off   (slot_r[ST_READ].meta.shim_off),
      .i_frame_len  (slot_r[ST_READ].meta.frame_len),
      .i_len_unknown(slot_r[ST_READ].meta.len_unknown),
      .i_lport      (slot_r[ST_READ].meta.sb.eg_port[LPORT_W-1:0]),
      .i_mtu        (regs.mtu),
      .o_decision   (decision)
  );

  // User word, zero for a container the configuration does not have
  localparam int CONT_SEL_W = (NUM_CONT > 1) ? $clog2(NUM_CONT) : 1;

  logic [  TS_W-1:0] egress_time_update_r;
  logic [ LAT_W-1:0] latency_update_r;
  logic [CONT_W-1:0] user_update_r;
  logic [CONT_W-1:0] user_word;

  assign user_word = (32'(regs.user_cont) < NUM_CONT) ?
      slot_r[ST_READ].body.hv[regs.user_cont[CONT_SEL_W-1:0]] : '0;

  always_ff @(posedge i_clk) begin
    egress_time_update_r <= egress_time_r;
    latency_update_r     <= latency;
    user_update_r        <= user_word;
  end

  // ===========================================================================
  // Metadata words
  // ===========================================================================
  logic [  TS_W-1:0] egress_time_pack_r;
  logic [ LAT_W-1:0] latency_pack_r;
  logic [CONT_W-1:0] user_pack_r;

  always_ff @(posedge i_clk) begin
    egress_time_pack_r <= egress_time_update_r;
    latency_pack_r     <= latency_update_r;
    user_pack_r        <= user_update_r;
  end

  logic [MD_MAX_WORDS-1:0][WORD_W-1:0] md;
  logic [    MD_CNT_W-1:0]             md_words;

  mi_tmd_pack u_pack (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_bitmap   (md_bitmap_read_r),
      .i_node_id  (regs.node_id),
      .i_ig_port  (slot_r[ST_PACK].meta.sb.ig_port),
      .i_eg_port  (slot_r[ST_PACK].meta.sb.eg_port),
      .i_latency  (latency_pack_r),
      .i_qid      (slot_r[ST_PACK].meta.sb.qid),
      .i_deq_depth(slot_r[ST_PACK].meta.sb.deq_depth),
      .i_ig_ts    (slot_r[ST_PACK].meta.sb.ig_ts),
      .i_eg_time  (egress_time_pack_r),
      .i_qavg     (qavg),
      .i_util     (util_word),
      .i_enq_depth(slot_r[ST_PACK].meta.sb.enq_depth),
      .i_user     (user_pack_r),
      .o_md       (md),
      .o_md_words (md_words)
  );

  // ===========================================================================
  // Result
  // ===========================================================================
  tel_decision_t decision_result_r;
  frame_events_t events_pack;
  frame_events_t events_result_r;
  frame_events_t events_nxt;
  tel_result_t   tel_nxt;
  tel_result_t   tel_r;
  frame_events_t events_r;
  logic          frame_pack;
  logic          frame_result;

  assign frame_pack = (kind_r[ST_PACK] == SLOT_FRAME);

  always_comb begin
    events_pack           = '0;
    events_pack.truncated = frame_pack && slot_r[ST_PACK].meta.prs.truncated;
    events_pack.parse_err = frame_pack && slot_r[ST_PACK].meta.prs.parse_err;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      decision_result_r.insert       <= 1'b0;
      decision_result_r.words        <= '0;
      decision_result_r.tel_edit     <= 1'b0;
      decision_result_r.hop_exceeded <= 1'b0;
      decision_result_r.mtu_exceeded <= 1'b0;
      decision_result_r.tel_mismatch <= 1'b0;
      decision_result_r.sink         <= 1'b0;
      decision_result_r.sink_err     <= 1'b0;
      events_result_r                <= '0;
    end else begin
      decision_result_r.insert       <= decision.insert;
      decision_result_r.words        <= decision.words;
      decision_result_r.tel_edit     <= decision.tel_edit;
      decision_result_r.hop_exceeded <= decision.hop_exceeded;
      decision_result_r.mtu_exceeded <= decision.mtu_exceeded;
      decision_result_r.tel_mismatch <= decision.tel_mismatch;
      decision_result_r.sink         <= decision.sink;
      decision_result_r.sink_err     <= decision.sink_err;
      events_result_r                <= events_pack;
    end
  end

  always_ff @(posedge i_clk) begin
    decision_result_r.shim_new <= decision.shim_new;
    decision_result_r.tel0_new <= decision.tel0_new;
  end

  assign frame_result = (kind_r[ST_RESULT] == SLOT_FRAME);

  always_comb begin
    tel_nxt    = '0;
    events_nxt = '0;
    if (frame_result) begin
      tel_nxt.insert          = decision_result_r.insert;
      tel_nxt.words           = decision_result_r.words;
      tel_nxt.md              = md;
      tel_nxt.md_words        = md_words;
      tel_nxt.tel_edit        = decision_result_r.tel_edit;
      tel_nxt.shim_new        = decision_result_r.shim_new;
      tel_nxt.tel0_new        = decision_result_r.tel0_new;
      tel_nxt.sink            = decision_result_r.sink;
      tel_nxt.sink_err        = decision_result_r.sink_err;
      events_nxt              = events_result_r;
      events_nxt.inserted     = decision_result_r.insert;
      events_nxt.hop_exceeded = decision_result_r.hop_exceeded;
      events_nxt.mtu_exceeded = decision_result_r.mtu_exceeded;
      events_nxt.tel_mismatch = decision_result_r.tel_mismatch;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tel_r    <= '0;
      events_r <= '0;
    end else begin
      tel_r    <= tel_nxt;
      events_r <= events_nxt;
    end
  end

  always_comb begin
    o_slot      = slot_r[ST_OUT];
    o_slot.kind = kind_r[ST_OUT];
  end

  assign o_tel    = tel_r;
  assign o_events = events_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  // Every slot leaves exactly TMD_LAT cycles after it entered, unless a
  // reset came in between. The history register has no other load.
  logic [TMD_LAT-1:0] run_history_r;

  always_ff @(posedge i_clk) begin
    run_history_r <= {run_history_r[TMD_LAT-2:0], i_rst_n};
  end

  a_kind_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) &run_history_r |-> o_slot.kind == $past(
      i_slot.kind, TMD_LAT
  ))
  else $error("mi_tmd: slot kind changed across the unit");

  a_quiet_other :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_slot.kind != SLOT_FRAME |-> o_tel == '0 && o_events == '0)
  else $error("mi_tmd: telemetry result on a slot without a frame");

  a_insert_words :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_tel.insert |-> o_tel.words == o_tel.md_words)
  else $error("mi_tmd: inserted word count differs from the bitmap word count");

  a_insert_processed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_tel.insert |-> o_slot.meta.rx == '0 && !o_slot.meta.prs.truncated &&
      !o_slot.meta.prs.parse_err && !o_slot.ctrl.ins_disable)
  else $error("mi_tmd: insertion into a skipped or disabled frame");

  a_insert_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_tel.insert |-> !o_slot.meta.len_unknown)
  else $error("mi_tmd: insertion into a frame of unknown length");

  a_insert_edit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !o_tel.tel_edit |-> !o_tel.insert && o_tel.words == '0)
  else $error("mi_tmd: insertion without a telemetry edit");

  a_no_report :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_tel.report == 1'b0 && o_tel.reasons == '0 && o_tel.collector == '0)
  else $error("mi_tmd: report fields belong to the flow watch");

  a_sink_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_tel.sink || o_tel.sink_err |-> o_slot.ctrl.sink && o_slot.meta.prs.shim_found &&
      !o_slot.ctrl.ins_disable && !o_tel.tel_edit && !o_tel.insert && !(o_tel.sink && o_tel.sink_err))
  else $error("mi_tmd: sink outcome on a frame that is not a sink frame, or with an edit");

  a_sink_no_counter :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_tel.sink || o_tel.sink_err |-> !o_events.inserted && !o_events.hop_exceeded &&
      !o_events.mtu_exceeded && !o_events.tel_mismatch)
  else $error("mi_tmd: sink frame counted as a transit outcome");

  a_sink_events_elsewhere :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !o_events.sink_strip && !o_events.sink_err)
  else $error("mi_tmd: sink events belong to the deparser");

  a_md_words :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(o_tel.md_words) <= MD_MAX_WORDS)
  else $error("mi_tmd: more metadata words than the bitmap allows");

endmodule
