// =============================================================================
// mi_dep_hdr.sv : header edit pipeline, one frame per cycle
// =============================================================================

module mi_dep_hdr
  import mi_pkg::*;
  import mi_dep_pkg::*;
(
    input  logic       i_clk,
    input  logic       i_rst_n,
    // Entry and its window, stage 0
    input  logic       i_valid,
    input  hrf_entry_t i_entry,
    input  dep_win_t   i_win,
    // Edited window, HDR_STAGES later
    output logic       o_valid,
    output dep_res_t   o_res,
    // Report request, one cycle later
    output logic       o_rpt_valid,
    output rpt_req_t   o_rpt,
    // Sink events, one cycle later
    output logic       o_sink_strip,
    output logic       o_sink_err
);

  localparam logic [HALF_W-1:0] IPV4_DSCP_MASK = 16'h00FC;
  localparam logic [HALF_W-1:0] IPV6_DSCP_MASK = 16'h0FC0;
  localparam int IPV4_DSCP_SHIFT = 2;
  localparam int IPV6_DSCP_SHIFT = 6;
  localparam int DSCP_W = 6;
  localparam int UDP_DPORT_HALF = 1;

  // ===========================================================================
  // Stage 0: skip, headers, telemetry block
  // ===========================================================================
  // A skipped frame leaves as received, so every edit below is gated by it
  logic                               skip;
  logic      [    NUM_CONT-1:0]       write;
  dep_hdr_t  [    NUM_INST-1:0]       hdr;
  logic                               has_shim;
  logic      [  HALF_IDX_W-1:0]       shim_half;
  logic                               transit;
  logic                               tel_edit;
  logic      [     WORDS_W-1:0]       ins_words;
  logic      [  WIN_HALVES-1:0]       len_add;
  logic      [MD_MAX_WORDS-1:0][31:0] md_words;
  logic      [  MD_BYTES*8-1:0]       md_bytes;
  logic      [      HALF_W-1:0]       len_delta;
  dep_info_t                          info;

  assign skip = (i_entry.meta.rx != '0) || i_entry.meta.prs.truncated || i_entry.meta.prs.parse_err;

  always_comb begin
    for (int c = 0; c < NUM_CONT; c++) begin
      write[c] = i_valid && !skip && i_entry.dirty[c] && i_entry.loc[c].valid;
    end
  end

  always_comb begin
    for (int i = 0; i < NUM_INST; i++) begin
      hdr_inst_t inst;
      logic      present;
      inst        = i_entry.meta.hdr[i];
      present     = !skip && inst.valid;
      hdr[i].ipv4 = present && inst.hclass == HC_IPV4;
      hdr[i].ipv6 = present && inst.hclass == HC_IPV6;
      hdr[i].udp  = present && inst.hclass == HC_UDP;
      hdr[i].tcp  = present && inst.hclass == HC_TCP;
      hdr[i].half = inst.offset[WIN_OFF_W-1:1];
    end
  end

  // The parser found the telemetry block, and headers recorded behind it
  // may reuse the instances of the shim and the telemetry header.
  assign has_shim  = !skip && i_entry.meta.prs.shim_found;
  assign shim_half = i_entry.meta.shim_off[WIN_OFF_W-1:1];
  assign transit   = has_shim && !i_entry.tel.sink && !i_entry.tel.sink_err;
  assign tel_edit  = transit && i_entry.tel.tel_edit;

  always_comb begin
    ins_words = '0;
    if (transit && i_entry.tel.insert) begin
      ins_words = (i_entry.tel.words > MD_CNT_W'(MD_MAX_WORDS)) ?
          WORDS_W'(MD_MAX_WORDS) : WORDS_W'(i_entry.tel.words);
    end
  end

  // ===========================================================================
  // Stage 0: sink strip and carrier
  // ===========================================================================
  // A sink frame is stripped when the read-ahead saw its whole block. One
  // that ended before its block end is a late sink error and leaves as a
  // frame without telemetry.
  logic                                 sink;
  logic                                 strip;
  logic                                 late_sink_err;
  logic [ SHIM_LEN_W-1:0]               shim_len;
  logic [BLOCK_END_W-1:0]               block_end;
  logic [ HALF_POS_W-1:0]               block_end_half;
  logic [BLOCK_END_W-1:0]               block_beats;
  logic [   NUM_INST-1:0]               l4_below;
  logic [   NUM_INST-1:0]               ip_inst;
  logic [   NUM_INST-1:0][NUM_INST-1:0] lower;
  logic [   NUM_INST-1:0]               ip_cand;
  logic [   NUM_INST-1:0]               carrier;
  logic [   NUM_INST-1:0]               dscp_ip;
  logic                                 carrier_udp;
  logic                                 carrier_tcp;
  logic [ HALF_IDX_W-1:0]               carrier_half;
  logic [ HALF_IDX_W-1:0]               dscp_half;
  logic                                 dscp_ipv6;
  logic                                 restore_en;
  logic [ HALF_IDX_W-1:0]               restore_half;
  logic [     HALF_W-1:0]               restore_mask;
  logic [     HALF_W-1:0]               restore_value;
  logic [     DSCP_W-1:0]               next_dscp;

  assign sink = has_shim && i_entry.tel.sink;
  assign strip = sink && !i_win.cut;
  assign late_sink_err = sink && i_win.cut;
  assign shim_len = i_entry.meta.shim[23:16];
  assign block_end = BLOCK_END_W'(i_entry.meta.shim_off) + BLOCK_END_W'({shim_len, 2'b00});
  assign block_end_half = (32'(block_end) >= WIN_BYTES) ? HALF_POS_W'(WIN_HALVES) :
      HALF_POS_W'(block_end[BLOCK_END_W-1:1]);
  assign block_beats = (block_end + BLOCK_END_W'(BEAT_BYTES - 1)) >> $clog2(BEAT_BYTES);
  assign next_dscp = i_entry.meta.shim[DSCP_W-1:0];

  // Header pairs, p in front of k, with ties broken by instance number
  always_comb begin
    for (int k = 0; k < NUM_INST; k++) begin
      for (int p = 0; p < NUM_INST; p++) begin
        lower[k][p] = (hdr[p].half < hdr[k].half) || (hdr[p].half == hdr[k].half && p < k);
      end
      ip_inst[k]  = hdr[k].ipv4 || hdr[k].ipv6;
      l4_below[k] = (hdr[k].udp || hdr[k].tcp) && hdr[k].half < shim_half;
    end
  end

  // The candidate that no later candidate follows
  function automatic logic [NUM_INST-1:0] last_of(
      input logic [NUM_INST-1:0] cand, input logic [NUM_INST-1:0][NUM_INST-1:0] order);
    logic [NUM_INST-1:0] result;
    for (int k = 0; k < NUM_INST; k++) begin
      logic [NUM_INST-1:0] higher;
      for (int p = 0; p < NUM_INST; p++) begin
        higher[p] = order[p][k];
      end
      result[k] = cand[k] && !(|(cand & higher));
    end
    return result;
  endfunction

  // The carrier is the last L4 header in front of the shim, and the DSCP
  // sits in the nearest IP header in front of the carrier
  always_comb begin
    carrier = last_of(l4_below, lower);
    for (int p = 0; p < NUM_INST; p++) begin
      ip_cand[p] = 1'b0;
      for (int k = 0; k < NUM_INST; k++) begin
        ip_cand[p] |= carrier[k] && lower[k][p];
      end
      ip_cand[p] &= ip_inst[p];
    end
    dscp_ip = last_of(ip_cand, lower);
  end

  always_comb begin
    carrier_udp  = 1'b0;
    carrier_tcp  = 1'b0;
    carrier_half = '0;
    for (int k = 0; k < NUM_INST; k++) begin
      carrier_udp |= carrier[k] && hdr[k].udp;
      carrier_tcp |= carrier[k] && hdr[k].tcp;
      carrier_half |= carrier[k] ? hdr[k].half : '0;
    end
    dscp_half = '0;
    dscp_ipv6 = 1'b0;
    for (int p = 0; p < NUM_INST; p++) begin
      dscp_half |= dscp_ip[p] ? hdr[p].half : '0;
      dscp_ipv6 |= dscp_ip[p] && hdr[p].ipv6;
    end
  end

  always_comb begin
    restore_en    = strip && (carrier_udp || (carrier_tcp && dscp_ip != '0));
    restore_half  = carrier_half + HALF_IDX_W'(UDP_DPORT_HALF);
    restore_mask  = '1;
    restore_value = i_entry.meta.shim[HALF_W-1:0];
    if (carrier_tcp) begin
      restore_half = dscp_half;
      if (dscp_ipv6) begin
        restore_mask  = IPV6_DSCP_MASK;
        restore_value = HALF_W'(next_dscp) << IPV6_DSCP_SHIFT;
      end else begin
        restore_mask  = IPV4_DSCP_MASK;
        restore_value = HALF_W'(next_dscp) << IPV4_DSCP_SHIFT;
      end
    end
  end

  // Lengths in front of the shim grow by the inserted bytes, or shrink by
  // the block of a stripped frame
  assign len_delta = strip ? HALF_W'(0) - HALF_W'({shim_len, 2'b00}) : HALF_W'({ins_words, 2'b00});

  always_comb begin
    len_add = '0;
    for (int i = 0; i < NUM_INST; i++) begin
      logic [HALF_POS_W-1:0] field;
      field = {1'b0, hdr[i].half} + HALF_POS_W'(hdr[i].ipv4 ? IPV4_LEN_HALF :
                                                 hdr[i].ipv6 ? IPV6_LEN_HALF : UDP_LEN_HALF);
      if ((ins_words != '0 || strip) && hdr[i].half < shim_half &&
          (hdr[i].ipv4 || hdr[i].ipv6 || hdr[i].udp) && !field[HALF_POS_W-1]) begin
        len_add[field[HALF_IDX_W-1:0]] = 1'b1;
      end
    end
  end

  // Metadata bytes in wire order, word 0 first and big-endian
  assign md_words = i_entry.tel.md;

  always_comb begin
    for (int w = 0; w < MD_MAX_WORDS; w++) begin
      for (int b = 0; b < MD_WORD_BYTES; b++) begin
        md_bytes[8*(MD_WORD_BYTES*w+b)+:8] = md_words[w][8*(MD_WORD_BYTES-1-b)+:8];
      end
    end
  end

  always_comb begin
    info.shape = i_win.shape;
    info.early_err = i_entry.meta.rx != '0;
    info.span_delete = strip;
    info.span_off = {1'b0, shim_half, 1'b0} + INS_OFF_W'(TEL_BLOCK_BYTES);
    info.span_words = SHIM_LEN_W'(ins_words);
    info.clone_beats = '0;
    info.blk_beats = i_win.blk_beats;
    info.blk_copy = i_win.blk_copy;
    info.skip_second = strip && !i_win.shape.ends && 32'(i_entry.meta.shim_off) <= BEAT_BYTES &&
        32'(block_end) >= WIN_BYTES;
    if (strip) begin
      info.span_off   = {1'b0, shim_half, 1'b0};
      info.span_words = shim_len;
      if (i_entry.tel.report && 32'(block_end) > WIN_BYTES) begin
        info.clone_beats = RPT_BEATS_W'(block_beats - BLOCK_END_W'(WIN_BEATS));
      end
    end
    info.md      = md_bytes;
    info.eg_port = i_entry.meta.sb.eg_port;
    info.qid     = i_entry.meta.sb.qid;
  end

  // ===========================================================================
  // Stage 0 to 1 registers
  // ===========================================================================
  window_t                           s1_window_r;
  dep_hdr_t [    NUM_INST-1:0]       s1_hdr_r;
  logic     [  HALF_IDX_W-1:0]       s1_shim_half_r;
  logic                              s1_tel_edit_r;
  logic     [            31:0]       s1_shim_new_r;
  logic     [            31:0]       s1_tel0_new_r;
  logic     [  WIN_HALVES-1:0]       s1_len_add_r;
  logic     [     WORDS_W-1:0]       s1_ins_words_r;
  logic     [MD_MAX_WORDS-1:0][31:0] s1_md_words_r;
  logic     [      HALF_W-1:0]       s1_len_delta_r;
  logic                              s1_strip_r;
  logic     [  HALF_POS_W-1:0]       s1_block_end_r;
  logic     [      HALF_W-1:0]       s1_body_sum_r;
  logic                              s1_restore_en_r;
  logic     [  HALF_IDX_W-1:0]       s1_restore_half_r;
  logic     [      HALF_W-1:0]       s1_restore_mask_r;
  logic     [      HALF_W-1:0]       s1_restore_value_r;

  always_ff @(posedge i_clk) begin
    s1_window_r        <= i_win.data;
    s1_hdr_r           <= hdr;
    s1_shim_half_r     <= shim_half;
    s1_tel_edit_r      <= tel_edit;
    s1_shim_new_r      <= i_entry.tel.shim_new;
    s1_tel0_new_r      <= i_entry.tel.tel0_new;
    s1_len_add_r       <= len_add;
    s1_ins_words_r     <= ins_words;
    s1_md_words_r      <= md_words;
    s1_len_delta_r     <= len_delta;
    s1_strip_r         <= strip;
    s1_block_end_r     <= block_end_half;
    s1_body_sum_r      <= i_win.body_sum;
    s1_restore_en_r    <= restore_en;
    s1_restore_half_r  <= restore_half;
    s1_restore_mask_r  <= restore_mask;
    s1_restore_value_r <= restore_value;
  end

  // ===========================================================================
  // Stages 1 to 6: write-back, fields, checksums
  // ===========================================================================
  window_t edited_window;
  window_t final_window;

  mi_dep_wb u_wb (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_hv           (i_entry.hv),
      .i_write        (write),
      .i_loc          (i_entry.loc),
      .i_window       (s1_window_r),
      .i_restore_en   (s1_restore_en_r),
      .i_restore_half (s1_restore_half_r),
      .i_restore_mask (s1_restore_mask_r),
      .i_restore_value(s1_restore_value_r),
      .i_tel_edit     (s1_tel_edit_r),
      .i_shim_half    (s1_shim_half_r),
      .i_shim_new     (s1_shim_new_r),
      .i_tel0_new     (s1_tel0_new_r),
      .i_len_add      (s1_len_add_r),
      .i_len_delta    (s1_len_delta_r),
      .o_window       (edited_window)
  );

  mi_dep_csum u_csum (
      .i_clk      (i_clk),
      .i_window   (s1_window_r),
      .i_hdr      (s1_hdr_r),
      .i_shim_half(s1_shim_half_r),
      .i_ins_words(s1_ins_words_r),
      .i_md       (s1_md_words_r),
      .i_strip    (s1_strip_r),
      .i_block_end(s1_block_end_r),
      .i_body_sum (s1_body_sum_r),
      .i_edited   (edited_window),
      .o_window   (final_window)
  );

  // ===========================================================================
  // Valid and frame fields
  // ===========================================================================
  logic      [HDR_STAGES-1:0] valid_r;
  dep_info_t [HDR_STAGES-1:0] info_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[HDR_STAGES-2:0], i_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    info_r <= {info_r[HDR_STAGES-2:0], info};
  end

  assign o_valid    = valid_r[HDR_STAGES-1];
  assign o_res.data = final_window;
  assign o_res.info = info_r[HDR_STAGES-1];

  // ===========================================================================
  // Report request
  // ===========================================================================
  // The clone is the window before any edit, already cut to the frame. An
  // export clones up to the block end, and a late sink error loses the sink
  // reason and keeps its report only for the reasons left.
  logic [        RSN_W-1:0] rpt_reasons;
  logic [CLONE_BYTES_W-1:0] clone_bytes;
  logic                     rpt_send;

  always_comb begin
    rpt_reasons = i_entry.tel.reasons;
    if (late_sink_err) begin
      rpt_reasons[RSN_SINK] = 1'b0;
    end
    rpt_send = i_entry.tel.report && !(late_sink_err && rpt_reasons == '0);
    clone_bytes = i_win.shape.two_beats ? CLONE_BYTES_W'(BEAT_BYTES) :
        CLONE_BYTES_W'(i_win.shape.last_bytes);
    if (strip) begin
      clone_bytes = CLONE_BYTES_W'(block_end);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_rpt_valid  <= 1'b0;
      o_sink_strip <= 1'b0;
      o_sink_err   <= 1'b0;
    end else begin
      o_rpt_valid  <= i_valid && rpt_send;
      o_sink_strip <= i_valid && strip;
      o_sink_err   <= i_valid && (i_entry.tel.sink_err || late_sink_err);
    end
  end

  always_ff @(posedge i_clk) begin
    o_rpt.clone       <= i_win.data;
    o_rpt.clone_bytes <= clone_bytes;
    o_rpt.md_words    <= i_entry.tel.md_words;
    o_rpt.md          <= i_entry.tel.md;
    o_rpt.reasons     <= rpt_reasons;
    o_rpt.collector   <= i_entry.tel.collector;
    o_rpt.sb          <= i_entry.meta.sb;
    o_rpt.frame_len   <= i_entry.meta.frame_len;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
  // Insertion offsets stay inside the window the checksum logic sees
  a_tel_in_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_valid && ins_words != '0) || info.span_off <= INS_OFF_W'(WIN_BYTES))
  else $error("mi_dep_hdr: telemetry block passes the window");

  a_block_even :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_valid && has_shim) || !i_entry.meta.shim_off[0])
  else $error("mi_dep_hdr: telemetry block at odd offset %0d", i_entry.meta.shim_off);

  // The read-ahead took the block entry of the same frame
  a_block_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_valid || i_win.tag == i_entry.meta.tag)
  else
    $error(
        "mi_dep_hdr: block entry %0h read for the frame of entry %0h", i_win.tag, i_entry.meta.tag
    );

  a_strip_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_valid && strip) || (32'(shim_len) >= 3 && 32'(block_end) <= RPT_CLONE_MAX))
  else $error("mi_dep_hdr: stripped block of %0d words at %0d", shim_len, i_entry.meta.shim_off);

  a_carrier_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_valid || ($onehot0(
      carrier
  ) && $onehot0(
      dscp_ip
  )))
  else $error("mi_dep_hdr: more than one carrier or DSCP header");

  a_window_paired :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_valid || i_win.shape.two_beats || i_win.shape.ends)
  else $error("mi_dep_hdr: one-beat window of a longer frame");

endmodule
