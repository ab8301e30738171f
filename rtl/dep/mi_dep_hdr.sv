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
    output rpt_req_t   o_rpt
);

  // ===========================================================================
  // Stage 0: skip, headers, telemetry block
  // ===========================================================================
  // A skipped frame leaves as received, so every edit below is gated by it
  logic                               skip;
  logic      [    NUM_CONT-1:0]       write;
  dep_hdr_t  [    NUM_INST-1:0]       hdr;
  logic                               has_shim;
  logic      [  HALF_IDX_W-1:0]       shim_half;
  logic                               tel_edit;
  logic      [     WORDS_W-1:0]       ins_words;
  logic      [  WIN_HALVES-1:0]       len_add;
  logic      [MD_MAX_WORDS-1:0][31:0] md_words;
  logic      [  MD_BYTES*8-1:0]       md_bytes;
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
  assign tel_edit  = has_shim && i_entry.tel.tel_edit;

  always_comb begin
    ins_words = '0;
    if (has_shim && i_entry.tel.insert) begin
      ins_words = (i_entry.tel.words > MD_CNT_W'(MD_MAX_WORDS)) ?
          WORDS_W'(MD_MAX_WORDS) : WORDS_W'(i_entry.tel.words);
    end
  end

  // Lengths in front of the shim grow by the inserted bytes
  always_comb begin
    len_add = '0;
    for (int i = 0; i < NUM_INST; i++) begin
      logic [HALF_POS_W-1:0] field;
      field = {1'b0, hdr[i].half} + HALF_POS_W'(hdr[i].ipv4 ? IPV4_LEN_HALF :
                                                 hdr[i].ipv6 ? IPV6_LEN_HALF : UDP_LEN_HALF);
      if (ins_words != '0 && hdr[i].half < shim_half &&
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
    info.shape     = i_win.shape;
    info.early_err = i_entry.meta.rx != '0;
    info.span_delete = 1'b0;
    info.span_off    = {1'b0, shim_half, 1'b0} + INS_OFF_W'(TEL_BLOCK_BYTES);
    info.span_words  = SHIM_LEN_W'(ins_words);
    info.clone_beats = '0;
    info.md        = md_bytes;
    info.eg_port   = i_entry.meta.sb.eg_port;
    info.qid       = i_entry.meta.sb.qid;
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

  always_ff @(posedge i_clk) begin
    s1_window_r    <= i_win.data;
    s1_hdr_r       <= hdr;
    s1_shim_half_r <= shim_half;
    s1_tel_edit_r  <= tel_edit;
    s1_shim_new_r  <= i_entry.tel.shim_new;
    s1_tel0_new_r  <= i_entry.tel.tel0_new;
    s1_len_add_r   <= len_add;
    s1_ins_words_r <= ins_words;
    s1_md_words_r  <= md_words;
  end

  // ===========================================================================
  // Stages 1 to 6: write-back, fields, checksums
  // ===========================================================================
  window_t edited_window;
  window_t final_window;

  mi_dep_wb u_wb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_hv       (i_entry.hv),
      .i_write    (write),
      .i_loc      (i_entry.loc),
      .i_window   (s1_window_r),
      .i_tel_edit (s1_tel_edit_r),
      .i_shim_half(s1_shim_half_r),
      .i_shim_new (s1_shim_new_r),
      .i_tel0_new (s1_tel0_new_r),
      .i_len_add  (s1_len_add_r),
      .i_len_delta(HALF_W'({s1_ins_words_r, 2'b00})),
      .o_window   (edited_window)
  );

  mi_dep_csum u_csum (
      .i_clk      (i_clk),
      .i_window   (s1_window_r),
      .i_hdr      (s1_hdr_r),
      .i_shim_half(s1_shim_half_r),
      .i_ins_words(s1_ins_words_r),
      .i_md       (s1_md_words_r),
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
  // The clone is the first beat before any edit, already cut to the frame
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_rpt_valid <= 1'b0;
    end else begin
      o_rpt_valid <= i_valid && i_entry.tel.report;
    end
  end

  always_ff @(posedge i_clk) begin
    o_rpt.clone       <= i_win.data;
    o_rpt.clone_bytes <= i_win.shape.two_beats ? CLONE_BYTES_W'(BEAT_BYTES) :
        CLONE_BYTES_W'(i_win.shape.last_bytes);
    o_rpt.md_words    <= i_entry.tel.md_words;
    o_rpt.md          <= i_entry.tel.md;
    o_rpt.reasons     <= i_entry.tel.reasons;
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

  a_window_paired :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_valid || i_win.shape.two_beats || i_win.shape.ends)
  else $error("mi_dep_hdr: one-beat window of a longer frame");

endmodule
