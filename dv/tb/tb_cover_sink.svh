// ============================================================================
// tb_cover_sink.svh : cover points of report lengths and sink frames
// ============================================================================
// Included in the body of class tb_cover.

  localparam int COVER_SINK_REASON = 7;
  localparam int TEL_SINK_ERR = 5;
  localparam int TEL_STRIPPED = 6;
  localparam int REPORT_CLONE_BYTE = 44;

  typedef enum int {
    SINK_STRIPPED,
    SINK_ERROR
  } sink_outcome_e;

  int            report_beats;
  int            block_end;
  bit            sink_with_watch;
  sink_outcome_e sink_outcome;

  // Beats of every report the model builds
  covergroup cg_report_beats;
    cp_beats: coverpoint report_beats {
      bins beats[] = {[1 : 11]};
    }
  endgroup

  // Stripped sink frames by the end of their block, and whether the flow
  // watch raised reasons with the export
  covergroup cg_sink_export;
    cp_block_end: coverpoint block_end {
      bins first_beat = {[1 : 128]};
      bins window = {[129 : 256]};
      bins past_window = {[257 : 1152]};
      bins tenth_beat = {[1153 : 1264]};
    }
    cp_watch: coverpoint sink_with_watch {
      bins export_alone = {0};
      bins with_reasons = {1};
    }
  endgroup

  covergroup cg_sink_outcome;
    cp_outcome: coverpoint sink_outcome {
      bins stripped = {SINK_STRIPPED};
      bins sink_error = {SINK_ERROR};
    }
  endgroup

  function void sample_sink(tb_frame frame);
    int length;
    int sink_case = mi_dpi_cov_tel_case();
    if (sink_case == TEL_SINK_ERR || sink_case == TEL_STRIPPED) begin
      sink_outcome = (sink_case == TEL_STRIPPED) ? SINK_STRIPPED : SINK_ERROR;
      cg_sink_outcome.sample();
    end
    if (!frame.exp_report) begin
      return;
    end
    length       = mi_dpi_rpt_len();
    report_beats = (length + BUS_BYTES - 1) / BUS_BYTES;
    cg_report_beats.sample();
    if (sink_case != TEL_STRIPPED || !frame.exp_reasons[COVER_SINK_REASON] ||
        length < REPORT_CLONE_BYTE + 2) begin
      return;
    end
    block_end = ((mi_dpi_rpt_byte(REPORT_CLONE_BYTE) & 'h7) << 8) |
        mi_dpi_rpt_byte(REPORT_CLONE_BYTE + 1);
    sink_with_watch = (frame.exp_reasons & ((1 << COVER_SINK_REASON) - 1)) != 0;
    cg_sink_export.sample();
  endfunction
