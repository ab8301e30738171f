// =============================================================================
// tb_dep.sv : deparser and inserter unit testbench
// =============================================================================

module tb_dep;
  import mi_pkg::*;
  import mi_dep_tb_pkg::*;

  `include "mi_model_dpi.svh"

  localparam int MAX_PRINTED = 20;
  localparam int DL_USED_W = $clog2(DL_BEATS + 1);
  localparam int HRF_USED_W = $clog2(HRF_DEPTH + 1);
  localparam int PHASE_LIMIT = 400_000;
  localparam int SETTLE_CYCLES = 40;

  // ===========================================================================
  // Clock, reset and watchdog
  // ===========================================================================
  logic        clk;
  logic        rst_n;
  longint      cycle;
  int unsigned cycle_limit;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial cycle_limit = mi_tb_pkg::max_cycles(3_000_000);

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > longint'(cycle_limit)) begin
      $fatal(1, "watchdog: no completion after %0d cycles", cycle);
    end
  end

  // ===========================================================================
  // Delay line, header-result FIFO and the unit
  // ===========================================================================
  logic                           dl_push_valid;
  logic                           dl_push_ready;
  dl_beat_t                       dl_push_beat;
  logic                           dl_valid;
  logic                           dl_ready;
  dl_beat_t                       dl_beat;
  logic          [ DL_USED_W-1:0] dl_used;

  logic                           hrf_push_valid;
  logic                           hrf_push_ready;
  hrf_entry_t                     hrf_push_entry;
  logic                           hrf_valid;
  logic                           hrf_ready;
  hrf_entry_t                     hrf_entry;
  logic          [HRF_USED_W-1:0] hrf_used;

  logic                           m_tvalid;
  logic                           m_tready;
  logic          [    DATA_W-1:0] m_tdata;
  logic          [    KEEP_W-1:0] m_tkeep;
  logic                           m_tlast;
  logic                           m_sof;
  logic          [    PORT_W-1:0] m_eg_port;
  logic          [     QID_W-1:0] m_qid;
  logic                           m_err;
  logic          [KEEP_CNT_W-1:0] m_bytes;
  logic                           rpt_valid;
  rpt_req_t                       rpt;
  logic                           rpt_beat_valid;
  logic          [    DATA_W-1:0] rpt_beat;
  frame_events_t                  events;

  mi_fifo_dw #(
      .DEPTH(DL_BEATS),
      .WIDTH($bits(dl_beat_t))
  ) u_dl (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_push_valid(dl_push_valid),
      .o_push_ready(dl_push_ready),
      .i_push_data (dl_push_beat),
      .o_pop_valid (dl_valid),
      .i_pop_ready (dl_ready),
      .o_pop_data  (dl_beat),
      .o_used      (dl_used)
  );

  mi_fifo_dw #(
      .DEPTH(HRF_DEPTH),
      .WIDTH($bits(hrf_entry_t))
  ) u_hrf (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_push_valid(hrf_push_valid),
      .o_push_ready(hrf_push_ready),
      .i_push_data (hrf_push_entry),
      .o_pop_valid (hrf_valid),
      .i_pop_ready (hrf_ready),
      .o_pop_data  (hrf_entry),
      .o_used      (hrf_used)
  );

  mi_dep u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_hrf_valid     (hrf_valid),
      .i_hrf           (hrf_entry),
      .o_hrf_ready     (hrf_ready),
      .i_dl_valid      (dl_valid),
      .i_dl_beat       (dl_beat),
      .o_dl_ready      (dl_ready),
      .o_m_tvalid      (m_tvalid),
      .i_m_tready      (m_tready),
      .o_m_tdata       (m_tdata),
      .o_m_tkeep       (m_tkeep),
      .o_m_tlast       (m_tlast),
      .o_m_sof         (m_sof),
      .o_m_eg_port     (m_eg_port),
      .o_m_qid         (m_qid),
      .o_m_err         (m_err),
      .o_m_bytes       (m_bytes),
      .o_rpt_valid     (rpt_valid),
      .o_rpt           (rpt),
      .o_rpt_beat_valid(rpt_beat_valid),
      .o_rpt_beat      (rpt_beat),
      .o_events        (events)
  );

  // Byte conservation of the span edit, following a random byte per frame
  logic [15:0] track;
  logic [ 5:0] track_md;
  logic [15:0] track_in_pos;
  logic [ 8:0] track_in_off;
  logic        track_in_delete;
  logic [ 7:0] track_in_words;

  mi_dep_span_check #(
      .BEAT_BYTES(BEAT_BYTES),
      .WORD_BYTES(4),
      .MAX_WORDS (MD_MAX_WORDS),
      .SPAN_W    (SHIM_LEN_W),
      .OFF_W     (9),
      .POS_W     (16)
  ) u_span_check (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_in_valid (u_dut.u_span.i_valid),
      .i_in_ready (u_dut.u_span.o_ready),
      .i_in_data  (u_dut.u_span.i_data),
      .i_in_bytes (u_dut.u_span.i_bytes),
      .i_in_last  (u_dut.u_span.i_last),
      .i_in_delete(u_dut.u_span.i_delete),
      .i_in_off   (u_dut.u_span.i_off),
      .i_in_words (u_dut.u_span.i_words),
      .i_in_md    (u_dut.u_span.i_md),
      .i_out_valid(u_dut.u_span.o_valid),
      .i_out_ready(u_dut.u_span.i_ready),
      .i_out_data (u_dut.u_span.o_data),
      .i_out_keep (u_dut.u_span.o_keep),
      .i_out_first(u_dut.u_span.o_first),
      .i_out_last (u_dut.u_span.o_last),
      .i_track    (track),
      .i_track_md (track_md),
      .o_in_pos   (track_in_pos),
      .o_in_off   (track_in_off),
      .o_in_delete(track_in_delete),
      .o_in_words (track_in_words)
  );


  // ===========================================================================
  // Run state
  // ===========================================================================
  mi_tb_pkg::mi_tb_random              rng;
  int                                  errors;
  int                                  printed;

  tb_frame                             send_q          [$];
  int                                  send_beat;
  tb_frame                             entry_q         [$];
  longint                              entry_at        [$];
  tb_frame                             expect_q        [$];
  rpt_req_t                            rpt_q           [$];
  logic                   [DATA_W-1:0] clone_q         [$];
  int                                  out_pos;
  bit                                  out_open;

  // Knobs of the running phase
  int                                  ready_pct;
  int                                  input_pct;
  int                                  lag_max;
  bit                                  hold_output;

  // Tallies
  longint                              frames_out;
  longint                              bytes_out;
  longint                              beats_out;
  longint                              grown_frames;
  longint                              inserted_frames;
  longint                              skipped_frames;
  longint                              late_frames;
  longint                              forced_zero;
  longint                              csum_checked;
  longint                              length_checked;
  longint                              reports_seen;
  longint                              tx_events;
  longint                              entries_pushed;
  longint                              frames_pushed;
  longint                              frames_started;
  bit                                  check_latency;

  function automatic void report_error(input string text);
    errors++;
    if (printed < MAX_PRINTED) begin
      printed++;
      $display("ERROR cycle %0d: %s", cycle, text);
    end
  endfunction

  // ===========================================================================
  // Expected output from the reference model
  // ===========================================================================
  function automatic int run_model(tb_frame frame);
    hrf_entry_t entry;
    int         out_len;
    entry = frame.entry;
    mi_dpi_edit_clear();
    mi_dpi_edit_block(frame.shim_off);
    for (int i = 0; i < NUM_INST; i++) begin
      mi_dpi_edit_hdr(i, int'(entry.meta.hdr[i].valid), int'(entry.meta.hdr[i].hclass),
                      int'(entry.meta.hdr[i].offset));
    end
    for (int c = 0; c < NUM_CONT; c++) begin
      mi_dpi_edit_cont(c, int'(entry.loc[c].valid), int'(entry.loc[c].offset),
                       int'(entry.loc[c].byte_mask), entry.hv[c], int'(entry.dirty[c]));
    end
    mi_dpi_edit_tel(int'(entry.tel.tel_edit), entry.tel.shim_new, entry.tel.tel0_new,
                    int'(entry.tel.insert), int'(entry.tel.words), int'(frame.skip));
    for (int w = 0; w < MD_MAX_WORDS; w++) begin
      mi_dpi_edit_md(w, entry.tel.md[w]);
    end
    for (int i = 0; i < frame.len(); i++) begin
      mi_dpi_edit_in_byte(i, int'(frame.data[i]));
    end
    out_len = mi_dpi_edit_run(frame.len());
    frame.expect_data.delete();
    for (int i = 0; i < out_len; i++) begin
      frame.expect_data.push_back(8'(mi_dpi_edit_out_byte(i)));
    end
    return out_len;
  endfunction

  // Picks a UDP checksum that the update takes to zero, which must then be
  // sent as 0xFFFF. The header lies in front of any inserted words.
  function automatic void force_zero(tb_frame frame);
    int candidates[$];
    int h;
    int field;
    int sent;
    int received;
    foreach (frame.hdrs[i]) begin
      field = csum_field(frame.hdrs[i]);
      if (frame.hdrs[i].hclass == HC_UDP && get16(
              frame.data, field
          ) != 0 && !frame.touched[field] && !frame.touched[field+1]) begin
        candidates.push_back(i);
      end
    end
    if (candidates.size() == 0) begin
      return;
    end
    h        = candidates[rng.below(candidates.size())];
    field    = csum_field(frame.hdrs[h]);
    received = get16(frame.data, field);
    sent     = get16(frame.expect_data, field);
    put16(frame.data, field, int'(fold(longint'(received) + 64'd65535 - longint'(sent))));
    foreach (frame.hdrs[i]) begin
      if (frame.hdrs[i].offset <= frame.hdrs[h].offset) begin
        frame.hdrs[i].csum_valid = 1'b0;
      end
    end
    void'(run_model(frame));
    if (get16(frame.expect_data, field) != 32'hFFFF) begin
      report_error($sformatf(
                   "reference gives UDP checksum %04h, not FFFF, for a zero result",
                   get16(
                       frame.expect_data, field
                   )
                   ));
    end
    frame.forced_zero = 1'b1;
  endfunction

  // ===========================================================================
  // Independent checks of the expected frame
  // ===========================================================================
  // Lengths and checksums that were right on input must be right again after
  // the edits, unless a written container broke what they rest on.
  function automatic void verify_expected(tb_frame frame);
    bytes_t out;
    int     out_len;
    int     growth;
    out     = frame.expect_data;
    out_len = out.size();
    growth  = 4 * frame.words;
    if (out_len != frame.len() + growth) begin
      report_error($sformatf("reference length %0d, expected %0d", out_len, frame.len() + growth));
      return;
    end
    if (frame.skip) begin
      return;
    end
    foreach (frame.hdrs[h]) begin
      tb_hdr_t hdr;
      int      field;
      bit      clean;
      int      ip;
      hdr   = frame.hdrs[h];
      field = csum_field(hdr);
      if (hdr.hclass == HC_SHIM || hdr.hclass == HC_TEL || hdr.hclass == HC_OTHER) begin
        continue;
      end

      // Length fields
      clean = 1'b1;
      for (int b = hdr.offset; b < hdr.offset + 6; b++) begin
        clean &= !frame.touched[b];
      end
      if (clean && (frame.shim_off < 0 || hdr.offset < frame.shim_off)) begin
        int want;
        int have;
        want = out_len - hdr.offset;
        have = -1;
        case (hdr.hclass)
          HC_IPV4: have = get16(out, hdr.offset + 2);
          HC_IPV6: begin
            have = get16(out, hdr.offset + 4);
            want -= IPV6_BYTES;
          end
          HC_UDP:  have = get16(out, hdr.offset + 4);
          default: want = -1;
        endcase
        if (have != want) begin
          report_error($sformatf(
                       "reference length field of class %0d at %0d is %0d, not %0d",
                       hdr.hclass,
                       hdr.offset,
                       have,
                       want
                       ));
        end
        length_checked += (want >= 0) ? 1 : 0;
      end

      // Checksums
      if (!hdr.csum_valid || frame.touched[field] || frame.touched[field+1]) begin
        continue;
      end
      ip = pseudo_ip(frame.hdrs, h);
      if (hdr.hclass == HC_IPV4) begin
        if (frame.touched[hdr.offset]) begin
          continue;
        end
        if (fold(sum_bytes(out, hdr.offset, hdr.offset + hdr.length)) != 16'hFFFF) begin
          report_error($sformatf("reference IPv4 checksum at %0d does not verify", hdr.offset));
        end
      end else begin
        // A written IHL, protocol or next header changes the pseudo-header
        // in ways no incremental update follows. A written IPv4 total length
        // can take the TCP length below zero, where 16-bit wrap differs.
        if (ip >= 0 && (frame.touched[frame.hdrs[ip].offset] ||
            frame.touched[frame.hdrs[ip].offset+6] || frame.touched[frame.hdrs[ip].offset+9])) begin
          continue;
        end
        if (ip >= 0 && hdr.hclass == HC_TCP && frame.hdrs[ip].hclass == HC_IPV4 &&
            (frame.touched[frame.hdrs[ip].offset+2] || frame.touched[frame.hdrs[ip].offset+3])) begin
          continue;
        end
        if (fold(l4_sum(out, frame.hdrs, h, out_len)) != 16'hFFFF) begin
          report_error(
              $sformatf(
              "reference L4 checksum of class %0d at %0d does not verify", hdr.hclass, hdr.offset));
        end
      end
      csum_checked++;
    end

    // Telemetry fields and the inserted words
    if (frame.shim_off >= 0) begin
      if (frame.entry.tel.tel_edit &&
          ({out[frame.shim_off], out[frame.shim_off+1], out[frame.shim_off+2],
            out[frame.shim_off+3]} != frame.entry.tel.shim_new)) begin
        report_error("reference shim word is not the new one");
      end
      for (int w = 0; w < frame.words; w++) begin
        int at;
        at = frame.shim_off + TEL_BLOCK + 4 * w;
        if ({out[at], out[at+1], out[at+2], out[at+3]} != frame.entry.tel.md[w]) begin
          report_error($sformatf("reference inserted word %0d is wrong", w));
        end
      end
    end
  endfunction

  // ===========================================================================
  // Frame source
  // ===========================================================================
  function automatic tb_frame new_frame(input tb_mix_t mix, input logic [15:0] tag);
    tb_frame frame;
    int      hdr_end;
    int      shim_off;
    int      stack_words;
    int      first;
    int      limit;
    int      len;
    int      reason;
    bit      malformed;
    frame = new();
    for (int attempt = 0; attempt < 20; attempt++) begin
      frame.hdrs.delete();
      hdr_end = lay_out(rng, mix, frame, shim_off, stack_words);
      first   = hdr_end + 4 * stack_words;
      if ((mix.fixed_len == 0 || first <= mix.fixed_len) && first <= mix.max_len) begin
        break;
      end
      if (attempt == 19) begin
        tb_hdr_t bare[$];
        add_hdr(bare, HC_OTHER, 0, ETH_BYTES, 1'b1);
        frame.hdrs  = bare;
        shim_off    = -1;
        stack_words = 0;
        first       = ETH_BYTES;
      end
    end
    frame.skip = 1'b0;
    reason     = -1;
    if (rng.chance(mix.pct_skip)) begin
      reason = int'(rng.below(6));
    end

    // Runts are short enough to end inside their first header
    if (reason == 1 && mix.fixed_len == 0) begin
      tb_hdr_t bare[$];
      add_hdr(bare, HC_OTHER, 0, ETH_BYTES, 1'b1);
      frame.hdrs  = bare;
      shim_off    = -1;
      stack_words = 0;
      first       = 1;
      limit       = MIN_FRAME - 1;
    end else begin
      first = (first < mix.min_len) ? mix.min_len : first;
      limit = rng.chance(mix.pct_long) ? mix.max_len : ((mix.max_len < 300) ? mix.max_len : 300);
      limit = (limit < first) ? first : limit;
    end
    frame.shim_off = shim_off;
    len = (mix.fixed_len != 0) ? mix.fixed_len : first + int'(rng.below(limit - first + 1));
    for (int i = 0; i < len; i++) begin
      frame.data.push_back(8'(rng.next()));
    end
    fill_headers(rng, frame, stack_words, mix);
    malformed = reason == 2;
    make_keeps(rng, frame, malformed);
    frame.late_err = frame.beats() >= 2 && rng.chance(mix.pct_late);
    make_entry(rng, frame, mix, tag);
    if (reason >= 0) begin
      make_skipped(frame, reason);
    end
    void'(run_model(frame));
    if (!frame.skip && rng.chance(mix.pct_force_zero)) begin
      force_zero(frame);
    end
    frame.expect_err = (frame.entry.meta.rx != '0) || frame.late_err;
    verify_expected(frame);
    return frame;
  endfunction

  logic [15:0] next_tag;

  task automatic queue_frame(tb_frame frame);
    send_q.push_back(frame);
    expect_q.push_back(frame);
    if (frame.entry.tel.report) begin
      rpt_req_t request;
      request = '0;
      for (int b = 0; b < WIN_BYTES && b < frame.len(); b++) begin
        request.clone[8*b+:8] = frame.data[b];
      end
      request.clone_bytes = CLONE_BYTES_W'((frame.len() < RPT_CLONE_BYTES) ? frame.len() : RPT_CLONE_BYTES);
      request.md_words = frame.entry.tel.md_words;
      request.md = frame.entry.tel.md;
      request.reasons = frame.entry.tel.reasons;
      request.collector = frame.entry.tel.collector;
      request.sb = frame.entry.meta.sb;
      request.frame_len = frame.entry.meta.frame_len;
      rpt_q.push_back(request);
      queue_clone_beats(frame, int'(request.clone_bytes));
    end
  endtask

  // Beats 2 and up of a clone longer than the window, as received
  task automatic queue_clone_beats(tb_frame frame, int clone_bytes);
    for (int beat = 2; beat * BEAT_BYTES < clone_bytes; beat++) begin
      logic [DATA_W-1:0] data;
      data = '0;
      for (int b = 0; b < BEAT_BYTES && beat * BEAT_BYTES + b < frame.len(); b++) begin
        data[8*b+:8] = frame.data[beat*BEAT_BYTES+b];
      end
      clone_q.push_back(data);
    end
  endtask

  task automatic make_frames(input int count, input tb_mix_t mix);
    repeat (count) begin
      queue_frame(new_frame(mix, next_tag));
      next_tag++;
    end
  endtask

  // ===========================================================================
  // Drivers
  // ===========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      dl_push_valid <= 1'b0;
      send_beat = 0;
    end else begin
      if (dl_push_valid && dl_push_ready) begin
        tb_frame frame;
        frame = send_q[0];
        if (send_beat == ((frame.beats() > 1) ? 1 : 0)) begin
          entry_q.push_back(frame);
          entry_at.push_back(cycle + longint'(rng.below(lag_max + 1)));
        end
        send_beat++;
        if (send_beat == frame.beats()) begin
          void'(send_q.pop_front());
          send_beat = 0;
          frames_pushed++;
        end
      end
      // A refused beat stays offered, as the FIFO requires
      if (dl_push_valid && !dl_push_ready) begin
        dl_push_valid <= 1'b1;
      end else if (send_q.size() > 0 && rng.chance(input_pct)) begin
        dl_push_valid <= 1'b1;
        dl_push_beat  <= send_q[0].beat(send_beat);
      end else begin
        dl_push_valid <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      hrf_push_valid <= 1'b0;
    end else begin
      if (hrf_push_valid && hrf_push_ready) begin
        void'(entry_q.pop_front());
        void'(entry_at.pop_front());
        entries_pushed++;
      end
      if (entry_q.size() > 0 && entry_at[0] <= cycle) begin
        hrf_push_valid <= 1'b1;
        hrf_push_entry <= entry_q[0].entry;
      end else begin
        hrf_push_valid <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    m_tready <= !hold_output && rng.chance(ready_pct);
    track    <= 16'(rng.next());
    track_md <= 6'(rng.below(MD_MAX_WORDS * 4));
  end

  // ===========================================================================
  // Output monitor
  // ===========================================================================
  // Checksums that took the all-zero-terms path, for the summary
  longint zero_sums;

  always @(posedge clk) begin
    if (rst_n && u_dut.u_hdr.valid_r[mi_dep_pkg::HDR_STAGES-1]) begin
      zero_sums +=
          longint'($countones(u_dut.u_hdr.u_csum.s6_zero_base_r & u_dut.u_hdr.u_csum.s6_upd_l4_r));
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      out_pos  = 0;
      out_open = 1'b0;
    end else begin
      if (events.tx_frame) begin
        tx_events++;
      end
      if (m_tvalid && m_tready) begin
        check_beat();
      end
      if (rpt_valid) begin
        check_report();
      end
      if (rpt_beat_valid) begin
        check_clone_beat();
      end
    end
  end

  task automatic check_clone_beat();
    if (clone_q.size() == 0) begin
      report_error("clone beat with none expected");
      return;
    end
    if (rpt_beat != clone_q[0]) begin
      report_error("clone beat differs from the frame as received");
    end
    void'(clone_q.pop_front());
  endtask

  task automatic check_beat();
    tb_frame              frame;
    int                   rest;
    int                   count;
    logic    [KEEP_W-1:0] keep;
    if (expect_q.size() == 0) begin
      report_error("output beat with no frame expected");
      return;
    end
    frame = expect_q[0];
    rest  = frame.expect_data.size() - out_pos;
    count = (rest < BEAT_BYTES) ? rest : BEAT_BYTES;
    keep  = (KEEP_W'(1) << count) - 1'b1;
    if (m_sof != (out_pos == 0)) begin
      report_error($sformatf("tag %0h: sof %0b at byte %0d", frame.entry.meta.tag, m_sof, out_pos));
    end
    if (out_pos == 0 && (m_eg_port != frame.entry.meta.sb.eg_port ||
                         m_qid != frame.entry.meta.sb.qid)) begin
      report_error($sformatf(
                   "tag %0h: first beat sideband %0h/%0h", frame.entry.meta.tag, m_eg_port, m_qid));
    end
    if (m_tkeep != keep || m_tlast != (rest <= BEAT_BYTES)) begin
      report_error($sformatf(
                   "tag %0h: keep %0d lanes last %0b at byte %0d of %0d",
                   frame.entry.meta.tag,
                   $countones(
                       m_tkeep
                   ),
                   m_tlast,
                   out_pos,
                   frame.expect_data.size()
                   ));
    end
    for (int b = 0; b < count; b++) begin
      if (m_tdata[8*b+:8] != frame.expect_data[out_pos+b]) begin
        report_error($sformatf(
                     "tag %0h: byte %0d is %02h, expected %02h",
                     frame.entry.meta.tag,
                     out_pos + b,
                     m_tdata[8*b+:8],
                     frame.expect_data[out_pos+b]
                     ));
        break;
      end
    end
    if (m_err != (m_tlast && frame.expect_err)) begin
      report_error($sformatf(
                   "tag %0h: err %0b on beat with last %0b", frame.entry.meta.tag, m_err, m_tlast));
    end
    beats_out++;
    out_pos += BEAT_BYTES;
    if (out_pos >= frame.expect_data.size()) begin
      void'(expect_q.pop_front());
      frames_out++;
      bytes_out += longint'(frame.expect_data.size());
      grown_frames += frame.grows() ? 1 : 0;
      inserted_frames += (frame.words > 0) ? 1 : 0;
      skipped_frames += frame.skip ? 1 : 0;
      late_frames += frame.late_err ? 1 : 0;
      forced_zero += frame.forced_zero ? 1 : 0;
      out_pos = 0;
    end
  endtask

  task automatic check_report();
    rpt_req_t want;
    reports_seen++;
    if (rpt_q.size() == 0) begin
      report_error("report request with none expected");
      return;
    end
    want = rpt_q.pop_front();
    if (rpt !== want) begin
      report_error($sformatf(
                   "report request differs: clone bytes %0d/%0d, md words %0d/%0d",
                   rpt.clone_bytes,
                   want.clone_bytes,
                   rpt.md_words,
                   want.md_words
                   ));
    end
  endtask

  // ===========================================================================
  // Latency and full rate
  // ===========================================================================
  longint pop_cycles      [$];
  bit     first_seen;
  int     latency_checked;
  bit     measure;
  longint measured_cycles;
  longint measured_beats;
  longint bubbles;

  always @(posedge clk) begin
    if (!rst_n) begin
      pop_cycles.delete();
      first_seen = 1'b0;
    end else begin
      if (m_tvalid && m_sof && !first_seen && pop_cycles.size() > 0) begin
        if (check_latency && cycle - pop_cycles[0] != longint'(DEP_LAT)) begin
          report_error(
              $sformatf(
              "first beat %0d cycles after its entry, not %0d", cycle - pop_cycles[0], DEP_LAT));
        end
        latency_checked += check_latency ? 1 : 0;
        void'(pop_cycles.pop_front());
        first_seen = 1'b1;
      end
      if (m_tvalid && m_tready && m_tlast) begin
        first_seen = 1'b0;
      end
      if (hrf_valid && hrf_ready) begin
        pop_cycles.push_back(cycle);
      end
      if (measure && send_q.size() > 0 && dl_used >= DL_USED_W'(8)) begin
        measured_cycles++;
        if (m_tvalid && m_tready) begin
          measured_beats++;
        end
        if (!m_tvalid) begin
          bubbles++;
          report_error("output idle while frames and their results wait");
        end
      end
    end
  end

  // ===========================================================================
  // Phases
  // ===========================================================================
  task automatic wait_drained(input string name);
    longint start;
    start = cycle;
    while (expect_q.size() > 0 || send_q.size() > 0 || entry_q.size() > 0) begin
      @(posedge clk);
      if (cycle - start > longint'(PHASE_LIMIT)) begin
        report_error(
            $sformatf(
            "%s: %0d frames still expected after %0d cycles", name, expect_q.size(), PHASE_LIMIT));
        return;
      end
    end
    repeat (SETTLE_CYCLES) @(posedge clk);
    if (rpt_q.size() != 0) begin
      report_error($sformatf("%s: %0d report requests missing", name, rpt_q.size()));
    end
    if (clone_q.size() != 0) begin
      report_error($sformatf("%s: %0d clone beats missing", name, clone_q.size()));
    end
    $display("phase %-14s done at cycle %0d, %0d frames out", name, cycle, frames_out);
  endtask

  task automatic do_reset();
    rst_n <= 1'b0;
    repeat (4) @(posedge clk);
    send_q.delete();
    entry_q.delete();
    entry_at.delete();
    expect_q.delete();
    rpt_q.delete();
    clone_q.delete();

    // The event of a frame that left just before the reset is lost with the
    // counters it would have reached
    tx_events = frames_out;
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  task automatic phase_random(input string name, input int count, input tb_mix_t mix,
                              input int ready, input int input_rate, input int lag);
    ready_pct = ready;
    input_pct = input_rate;
    lag_max   = lag;
    make_frames(count, mix);
    wait_drained(name);
  endtask

  // Output held until the delay line is full, then run with a backlog
  task automatic phase_full_rate(input string name, input int count, input tb_mix_t mix,
                                 input int ready);
    longint start_cycles;
    longint start_beats;
    ready_pct   = ready;
    input_pct   = 100;
    lag_max     = 0;
    hold_output = 1'b1;
    make_frames(count, mix);
    while (dl_used < DL_USED_W'(DL_BEATS - 8) && send_q.size() > 0) begin
      @(posedge clk);
    end
    repeat (20) @(posedge clk);
    hold_output = 1'b0;
    repeat (DEP_LAT + 4) @(posedge clk);
    start_cycles = measured_cycles;
    start_beats  = measured_beats;
    measure      = 1'b1;
    wait_drained(name);
    measure = 1'b0;
    $display("phase %-14s %0d beats in %0d cycles with a backlog, ready %0d%%", name,
             measured_beats - start_beats, measured_cycles - start_cycles, ready);
  endtask

  // One frame at a time into an idle unit
  task automatic phase_latency(input string name, input int count, input tb_mix_t mix);
    ready_pct     = 100;
    input_pct     = 100;
    lag_max       = 0;
    check_latency = 1'b1;
    repeat (count) begin
      tb_frame frame;
      frame = new_frame(mix, next_tag);
      next_tag++;
      lag_max = 30;
      queue_frame(frame);
      wait_drained(name);
    end
    check_latency = 1'b0;
  endtask

  // Resets land at random points of a running stream
  task automatic phase_reset(input int rounds, input tb_mix_t mix);
    ready_pct = 70;
    input_pct = 90;
    lag_max   = 20;
    repeat (rounds) begin
      make_frames(40, mix);
      repeat (50 + rng.below(1500)) @(posedge clk);
      do_reset();
      next_tag = 16'(rng.next());
    end
    make_frames(60, mix);
    wait_drained("after reset");
  endtask

  string mode;

  initial begin
    tb_mix_t mix;
    rng           = new(mi_tb_pkg::run_seed());
    errors        = 0;
    printed       = 0;
    hold_output   = 1'b0;
    measure       = 1'b0;
    check_latency = 1'b0;
    ready_pct     = 100;
    input_pct     = 100;
    lag_max       = 0;
    next_tag      = 16'(rng.next());
    if (!$value$plusargs("mode=%s", mode)) begin
      mode = "random";
    end
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    mix = default_mix();
    case (mode)
      "directed": begin
        // Isolated frames of each size class meet DEP_LAT exactly
        mix.pct_long = 30;
        phase_latency("latency", 40, mix);

        // Every length from 60 to 300 bytes, with and without insertion
        for (int len = MIN_FRAME; len <= 300; len++) begin
          mix.fixed_len = len;
          make_frames(4, mix);
        end
        mix.fixed_len = 0;
        phase_random("sweep", 0, mix, 80, 100, 10);

        // Growth across a beat boundary and insertion at the frame end
        mix            = default_mix();
        mix.max_len    = 140;
        mix.pct_tel    = 100;
        mix.pct_insert = 100;
        phase_random("boundary", 1000, mix, 60, 100, 5);

        // Checksums that come out zero, zero UDP checksums, tunnels
        mix                = default_mix();
        mix.pct_force_zero = 100;
        mix.pct_tunnel     = 60;
        mix.pct_skip       = 0;
        phase_random("checksums", 1000, mix, 90, 100, 5);

        // Checksum fields overwritten by containers, nested in tunnels
        mix                = default_mix();
        mix.pct_csum_write = 100;
        mix.pct_tunnel     = 70;
        mix.pct_skip       = 0;
        phase_random("csum_write", 1000, mix, 90, 100, 5);

        // Checksums of 0xFFFF whose sums hold only zero terms stay 0xFFFF
        mix               = default_mix();
        mix.pct_ones_csum = 90;
        mix.pct_bad_csum  = 0;
        mix.pct_zero_udp  = 0;
        mix.pct_tunnel    = 50;
        mix.pct_skip      = 0;
        mix.quiet         = 1'b1;
        mix.zero_terms    = 1'b1;
        phase_random("zero_terms", 500, mix, 90, 100, 5);
        mix.quiet = 1'b0;
        phase_random("ones_inserted", 500, mix, 90, 100, 5);
      end
      "fullrate": begin
        // One-beat frames that stay one beat, one per cycle
        mix           = default_mix();
        mix.max_len   = 128;
        mix.no_growth = 1'b1;
        mix.pct_skip  = 5;
        phase_full_rate("one_beat", 4000, mix, 100);

        // Frames that grow from one beat to two
        mix            = default_mix();
        mix.min_len    = 81;
        mix.max_len    = 128;
        mix.pct_tel    = 100;
        mix.pct_insert = 100;
        phase_full_rate("grow", 2000, mix, 100);

        // Mixed sizes, full rate and under backpressure
        mix = default_mix();
        phase_full_rate("mixed", 800, mix, 100);
        phase_full_rate("mixed_bp", 600, mix, 60);
      end
      "reset": begin
        phase_reset(12, mix);
      end
      "block": begin
        // A lone shim in front of the block, and headers behind the block
        // recorded in the instance of its shim or telemetry header
        mix.pct_tel    = 100;
        mix.pct_insert = 90;
        mix.pct_decoy  = 50;
        mix.pct_reuse  = 50;
        mix.pct_tunnel = 40;
        phase_random("block", 1500, mix, 90, 100, 10);
      end
      default: begin
        phase_random("smooth", 1000, mix, 100, 100, 40);
        phase_random("backpressure", 1000, mix, 50, 90, 60);
        phase_random("sparse", 400, mix, 20, 60, 100);
        mix.pct_long = 60;
        phase_random("long", 300, mix, 85, 100, 20);
      end
    endcase

    // Summary
    if (tx_events != frames_out) begin
      report_error($sformatf("%0d tx_frame events for %0d frames", tx_events, frames_out));
    end
    if (mi_dpi_model_errors() != 0) begin
      report_error($sformatf("reference model reports %0d errors", mi_dpi_model_errors()));
    end
    $display("frames %0d, bytes %0d, beats %0d, grown %0d, inserted %0d, skipped %0d, late %0d",
             frames_out, bytes_out, beats_out, grown_frames, inserted_frames, skipped_frames,
             late_frames);
    $display("checksums verified %0d, lengths verified %0d, forced zero %0d, reports %0d",
             csum_checked, length_checked, forced_zero, reports_seen);
    $display("L4 checksums with only zero terms %0d", zero_sums);
    if (latency_checked > 0) begin
      $display("latency checked on %0d frames, %0d cycles each", latency_checked, DEP_LAT);
    end
    if (measured_cycles > 0) begin
      $display("full rate: %0d beats in %0d cycles with a backlog, %0d idle cycles",
               measured_beats, measured_cycles, bubbles);
    end
    if (errors == 0 && frames_out > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("ERROR: %0d errors", errors);
    end
    $finish;
  end

endmodule
