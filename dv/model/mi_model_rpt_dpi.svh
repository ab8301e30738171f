// ---------------------------------------------------------------------------
// mi_model_rpt_dpi.svh : DPI-C imports of the report request model
// ---------------------------------------------------------------------------

// Model reset with empty buckets, and a register write at a given time,
// with the buckets capped up to cap_ns and uncapped from there to now_ns
import "DPI-C" function void mi_dpi_rpt_reset();
import "DPI-C" function int mi_dpi_rpt_write(
  input int unsigned     addr,
  input int unsigned     data,
  input longint unsigned now_ns,
  input longint unsigned cap_ns
);

// Clone bytes of the next request past its first beat, byte 128 x beat in
// bits 7:0 of word 0
import "DPI-C" function void mi_dpi_rpt_clone_beat(
  input int          beat,
  input int unsigned data[32]
);

// Returns 0 sent, 1 token drop, 2 FIFO-full drop, 3 reports off. The clone
// holds byte 0 in bits 7:0 of word 0, and clone_bytes can reach 1,264 with
// the beats given before. A report of b beats takes b tokens of the bucket
// capped up to cap_ns with the gain from there to now_ns added, and can use
// at most RPT_BURST of them. full is taken while the reports held and this
// one have more than RPT_FIFO_BEATS beats. The model state goes on from
// outcome follow where it is 0 to 3, and from its own outcome where it is
// -1.
import "DPI-C" function int mi_dpi_rpt_request(
  input int              collector,
  input int unsigned     reasons,
  input int              md_words,
  input int unsigned     md[12],
  input int              clone_bytes,
  input int unsigned     clone[32],
  input int unsigned     qid,
  input int unsigned     hdr_len,
  input longint unsigned now_ns,
  input longint unsigned cap_ns,
  input int              full,
  input int              follow
);
import "DPI-C" function int mi_dpi_rpt_req_len();
import "DPI-C" function int mi_dpi_rpt_req_byte(input int index);

// A beat of the oldest report accepted: rpt_beat_left for every beat but
// its last, rpt_left for its last. Reports placed and not yet sent, and
// their beats not yet accepted.
import "DPI-C" function void mi_dpi_rpt_beat_left();
import "DPI-C" function void mi_dpi_rpt_left();
import "DPI-C" function int mi_dpi_rpt_held();
import "DPI-C" function int mi_dpi_rpt_held_beats();
