// ---------------------------------------------------------------------------
// mi_model_dpi.svh : DPI-C imports of the reference model
// ---------------------------------------------------------------------------

// Model state
import "DPI-C" function int mi_dpi_size_mismatch(
  input int stages,
  input int containers,
  input int operations,
  input int em_rows,
  input int tcm_entries,
  input int programs,
  input int sal_words,
  input int flow_records,
  input int pg_entries,
  input int parse_steps,
  input int instances,
  input int rpt_fifo_beats,
  input int dl_beats,
  input int hrf_depth,
  input int side_depth
);
import "DPI-C" function void mi_dpi_reset();

// Stops the run when the model was built for other sizes than mi_pkg
function automatic void mi_model_check_sizes();
  int mismatch;
  mismatch = mi_dpi_size_mismatch(
      mi_pkg::NUM_STAGES,
      mi_pkg::NUM_CONT,
      mi_pkg::NUM_OPS,
      mi_pkg::EM_ROWS,
      mi_pkg::TCM_ENTRIES,
      mi_pkg::ACT_PROGS,
      mi_pkg::SAL_WORDS,
      mi_pkg::FW_RECORDS,
      mi_pkg::PG_ENTRIES,
      mi_pkg::PRS_STEPS,
      mi_pkg::NUM_INST,
      mi_pkg::RPT_FIFO_BEATS,
      mi_pkg::DL_BEATS,
      mi_pkg::HRF_DEPTH,
      mi_pkg::SIDE_DEPTH
  );
  if (mismatch != 0) begin
    $fatal(1, "the reference model was built for other sizes than mi_pkg (size %0d differs)",
           mismatch);
  end
endfunction
import "DPI-C" function int mi_dpi_reg_write(
  input int unsigned addr,
  input int unsigned data,
  input int unsigned strb
);
import "DPI-C" function int mi_dpi_reg_read(
  input  int unsigned addr,
  output int unsigned data
);
import "DPI-C" function void mi_dpi_save(input int slot);
import "DPI-C" function void mi_dpi_restore(input int slot);
import "DPI-C" function void mi_dpi_hold_commands(input int on);
import "DPI-C" function void mi_dpi_command_done(input int kind);
import "DPI-C" function void mi_dpi_util_interval(
  input int unsigned count0,
  input int unsigned count1,
  input int unsigned count2,
  input int unsigned count3,
  input int unsigned count4,
  input int unsigned count5,
  input int unsigned count6,
  input int unsigned count7
);

// Frame in: begin, one call per beat, end
import "DPI-C" function void mi_dpi_frame_begin(
  input int unsigned     ig_port,
  input int unsigned     eg_port,
  input int unsigned     qid,
  input int unsigned     enq_depth,
  input int unsigned     deq_depth,
  input longint unsigned ig_ts,
  input int              sb_err
);
import "DPI-C" function void mi_dpi_frame_beat(
  input int unsigned data[32],
  input int unsigned keep[ 4]
);

// Returns bit 0 discarded, bit 1 err, bit 2 has_report
import "DPI-C" function int mi_dpi_frame_end(
  input int              aborted,
  input longint unsigned egress_time,
  input int unsigned     util_epoch
);

// Frame out: lengths and bytes of the last frame_end
import "DPI-C" function int mi_dpi_out_len();
import "DPI-C" function int mi_dpi_out_byte(input int index);
import "DPI-C" function int mi_dpi_rpt_len();
import "DPI-C" function int mi_dpi_rpt_collector();
import "DPI-C" function int mi_dpi_rpt_byte(input int index);

// Diagnostics of the last frame_end
import "DPI-C" function int mi_dpi_out_bypass();
import "DPI-C" function int mi_dpi_out_parse_err();
import "DPI-C" function int mi_dpi_out_truncated();
import "DPI-C" function int mi_dpi_out_skipped();
import "DPI-C" function int mi_dpi_out_words();
import "DPI-C" function int mi_dpi_out_hdr_len();
import "DPI-C" function int mi_dpi_out_rpt_raised();
import "DPI-C" function int unsigned mi_dpi_out_rpt_reasons();
import "DPI-C" function int mi_dpi_out_removed();

// Coverage record of the last frame_end. mi_dpi_cov_rx gives bit 0 sideband
// error, 1 runt, 2 giant, 3 malformed keep, 4 abort. mi_dpi_cov_tel_case
// gives 0 none, 1 mismatch, 2 hop count, 3 MTU, 4 inserted, 5 sink error and
// 6 stripped. A parse edge is the position of the step's entry in the
// default parse graph, or -1.
import "DPI-C" function int mi_dpi_cov_rx();
import "DPI-C" function int mi_dpi_cov_tel_case();
import "DPI-C" function int mi_dpi_cov_insert_off();
import "DPI-C" function int mi_dpi_cov_parse_end();
import "DPI-C" function int mi_dpi_cov_parse_steps();
import "DPI-C" function int mi_dpi_cov_parse_edges();
import "DPI-C" function int mi_dpi_cov_parse_edge(input int step);
import "DPI-C" function int mi_dpi_cov_parse_class(input int step);
import "DPI-C" function int mi_dpi_cov_stage(
  input int stage,
  input int field
);

// Events the frame calls do not carry
import "DPI-C" function void mi_dpi_rx_discard(input int beats);
import "DPI-C" function void mi_dpi_fw_age(input longint unsigned now_ns);
import "DPI-C" function void mi_dpi_rpt_dropped(
  input int          collector,
  input int          cause,
  input int unsigned count
);
import "DPI-C" function int mi_dpi_irq();
import "DPI-C" function int mi_dpi_model_errors();

// Deparser edit: load the descriptor, then run on a frame pushed bytewise
import "DPI-C" function void mi_dpi_edit_clear();
import "DPI-C" function void mi_dpi_edit_block(input int shim_off);
import "DPI-C" function void mi_dpi_edit_hdr(
  input int index,
  input int valid,
  input int hclass,
  input int offset
);
import "DPI-C" function void mi_dpi_edit_cont(
  input int          index,
  input int          valid,
  input int          offset,
  input int          byte_mask,
  input int unsigned value,
  input int          dirty
);
import "DPI-C" function void mi_dpi_edit_tel(
  input int          tel_edit,
  input int unsigned shim_new,
  input int unsigned tel0_new,
  input int          insert,
  input int          words,
  input int          skip
);
import "DPI-C" function void mi_dpi_edit_strip(
  input int strip,
  input int words
);
import "DPI-C" function void mi_dpi_edit_md(
  input int          index,
  input int unsigned value
);
import "DPI-C" function void mi_dpi_edit_in_byte(
  input int index,
  input int value
);
import "DPI-C" function int mi_dpi_edit_run(input int len);
import "DPI-C" function int mi_dpi_edit_out_byte(input int index);

// Telemetry source of the driver, for round trips: push the plain frame
// bytewise, run, and read the instrumented frame (-1 without a carrier)
import "DPI-C" function void mi_dpi_source_in_byte(
  input int index,
  input int value
);
import "DPI-C" function int mi_dpi_source_run(
  input int len,
  input int shim_port,
  input int shim_dscp,
  input int bitmap,
  input int rhc,
  input int domain
);
import "DPI-C" function int mi_dpi_source_out_byte(input int index);

// Table RAM errors the testbench injects, and where entries sit
import "DPI-C" function void mi_dpi_ecc_inject(
  input int          ram,
  input int unsigned loc,
  input int          flips,
  input int unsigned syndrome,
  input int unsigned raw_lo,
  input int unsigned raw_hi
);
import "DPI-C" function int mi_dpi_ecc_faults();
import "DPI-C" function void mi_dpi_ecc_scrub(
  input int          ram,
  input int unsigned loc,
  input int unsigned addr
);
import "DPI-C" function int mi_dpi_em_locate(
  input int          stage,
  input int unsigned key0,
  input int unsigned key1,
  input int unsigned key2,
  input int unsigned key3
);
import "DPI-C" function int mi_dpi_fw_valid(input int nth);

// Flow watch slot by slot: a tracked frame, returning its reasons, and a
// scrub slot of a flow-record word with its ageing
import "DPI-C" function int unsigned mi_dpi_fw_frame(
  input int unsigned     cont[64],
  input int unsigned     qid,
  input int unsigned     deq_depth,
  input longint unsigned ig_ts,
  input longint unsigned egress_time,
  input int              enabled
);
import "DPI-C" function void mi_dpi_fw_scrub(
  input int unsigned     record,
  input longint unsigned now_ns
);
