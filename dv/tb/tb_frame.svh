// ============================================================================
// tb_frame.svh : input frame, its transfer record and expectation
// ============================================================================

class tb_frame;

  // Content and shaping
  int                              index;
  int                              source;
  string                           label;
  byte unsigned                    bytes         [$];
  logic            [ BUS_BITS-1:0] beat_data     [$];
  logic            [BUS_BYTES-1:0] beat_keep     [$];
  bit                              ends;
  bit                              stray;
  longint                          not_before;
  bit                              excluded;
  string                           tshark_bad;

  // Sideband
  bit              [         15:0] ig_port;
  bit              [         15:0] eg_port;
  bit              [          5:0] qid;
  bit              [         20:0] enq_depth;
  bit              [         20:0] deq_depth;
  bit              [         47:0] ig_ts;
  bit                              sb_err;

  // Transfer record
  logic            [ BUS_BITS-1:0] acc_data      [$];
  logic            [BUS_BYTES-1:0] acc_keep      [$];
  longint                          first_cycle;
  longint                          decide_cycle;
  bit                              decided;
  bit                              complete;
  bit                              aborted;
  bit                              sampled;
  longint unsigned                 egress_time;
  int unsigned                     util_epoch;

  // Model result
  bit                              exp_discarded;
  bit                              exp_err;
  byte unsigned                    exp_bytes     [$];
  bit                              exp_report;
  int unsigned                     exp_reasons;
  int                              exp_collector;
  byte unsigned                    exp_rpt       [$];
  int                              exp_words;

  function new();
    ends       = 1'b1;
    source     = -1;
    not_before = 0;
  endfunction

  function longint sample_cycle();
    return decide_cycle + longint'(SAMPLE_DELAY);
  endfunction

  // Well-formed beats from the bytes
  function void make_beats();
    int beats = (bytes.size() + BUS_BYTES - 1) / BUS_BYTES;
    beat_data.delete();
    beat_keep.delete();
    for (int b = 0; b < beats; b++) begin
      logic [ BUS_BITS-1:0] data = '0;
      logic [BUS_BYTES-1:0] keep = '0;
      for (int i = 0; i < BUS_BYTES; i++) begin
        int offset = b * BUS_BYTES + i;
        if (offset < bytes.size()) begin
          data[8*i+:8] = bytes[offset];
          keep[i]      = 1'b1;
        end
      end
      beat_data.push_back(data);
      beat_keep.push_back(keep);
    end
  endfunction

  // Random sideband with the ingress timestamp some way before now
  function void random_sideband(longint unsigned now_ns);
    ig_port   = 16'($urandom());
    eg_port   = 16'($urandom());
    qid       = 6'($urandom());
    enq_depth = 21'($urandom());
    deq_depth = 21'($urandom());
    ig_ts     = 48'(now_ns - 64'($urandom_range(20000, 0)));
    sb_err    = 1'b0;
  endfunction

  function string describe();
    return $sformatf("frame %0d (%s, %0d bytes, source %0d)", index, label, bytes.size(), source);
  endfunction

endclass

// Frame or report collected at an output
class tb_out;
  byte unsigned        bytes       [$];
  bit           [15:0] eg_port;
  bit           [ 5:0] qid;
  bit                  err;
  bit           [ 1:0] collector;
  longint              first_valid;
  longint              first_cycle;
  longint              last_cycle;
endclass
