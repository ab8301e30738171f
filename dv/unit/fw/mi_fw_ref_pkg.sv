// =============================================================================
// mi_fw_ref_pkg.sv : serial reference of the flow watch
// =============================================================================

package mi_fw_ref_pkg;

  import mi_pkg::*;
  import mi_secded_ref_pkg::*;

  localparam int REC_W = 64;
  localparam int REC_CODE_W = REC_W + 8;
  localparam int PER_WORD = 4;
  localparam int NUM_WORDS = FW_RECORDS / PER_WORD;
  localparam longint unsigned STAMP_MASK = (64'd1 << 30) - 1;
  localparam longint unsigned AGE_LIMIT = 64'd1 << 29;
  localparam longint unsigned LAT_MAX = (64'd1 << 32) - 1;
  localparam longint unsigned TS_MASK = (64'd1 << 48) - 1;

  // Reason bits of the report header
  localparam int R_LAT = 0;
  localparam int R_DEPTH = 1;
  localparam int R_NEW = 2;
  localparam int R_EVICT = 3;
  localparam int R_REFRESH = 4;
  localparam int R_UP = 5;
  localparam int R_DOWN = 6;

  typedef logic [NUM_CONT-1:0][CONT_W-1:0] hv_t;

  // One frame as the flow watch sees it
  typedef struct {
    hv_t                hv;
    logic [QID_W-1:0]   qid;
    logic [DEPTH_W-1:0] deq_depth;
    logic [TS_W-1:0]    ig_ts;
    logic [TIME_W-1:0]  now;
  } frame_t;

  typedef struct {
    bit         report;
    logic [7:0] reasons;
  } frame_result_t;

  typedef struct {
    bit          valid;
    bit          corrected;
    bit          uncorrected;
    logic [15:0] addr;
    logic [9:0]  syndrome;
  } ecc_t;

  typedef struct {
    logic [63:0] data;
    bit          single;
    bit          double_error;
  } read_result_t;

  typedef struct {
    bit          high32;
    logic [31:0] high;
    bit          low32;
    logic [31:0] low;
    bit          depth_metric;
    bit          enable;
    bit          state;
  } hyst_t;

  // ===========================================================================
  // Spec functions
  // ===========================================================================
  // CRC-32 with polynomial FW_POLY, zero start, bit by bit from the first
  // bit of the first word
  function automatic logic [31:0] crc_words(input logic [31:0] words[$]);
    logic [31:0] crc;
    bit          feedback;
    crc = '0;
    foreach (words[w]) begin
      for (int i = 31; i >= 0; i--) begin
        feedback = crc[31] ^ words[w][i];
        crc = {crc[30:0], 1'b0} ^ (feedback ? FW_POLY : 32'h0);
      end
    end
    return crc;
  endfunction

  function automatic logic [7:0] saturate_bucket(input longint unsigned value);
    return (value > 255) ? 8'd255 : 8'(value);
  endfunction

  function automatic logic [7:0] bucket_distance(input logic [7:0] a, input logic [7:0] b);
    return (a > b) ? a - b : b - a;
  endfunction

  // ===========================================================================
  // Model
  // ===========================================================================
  class fw_model;
    // Registers
    bit                           sel_valid   [FW_HASH_CONT];
    int unsigned                  sel_cont    [FW_HASH_CONT];
    int unsigned                  lat_shift;
    int unsigned                  depth_shift;
    logic        [           7:0] lat_delta;
    logic        [           7:0] depth_delta;
    logic        [          29:0] refresh;
    int unsigned                  time_shift;

    // State
    logic        [          63:0] records     [  FW_RECORDS];
    logic        [REC_CODE_W-1:0] flips       [  FW_RECORDS];
    hyst_t                        hyst        [  NUM_QUEUES];

    // Coverage of reasons
    int unsigned                  reason_count[           8];

    function new();
      reset();
    endfunction

    // Registers, records and entries as a reset and its sweep leave them
    function void reset();
      foreach (sel_valid[i]) begin
        sel_valid[i] = 1'b0;
        sel_cont[i]  = 0;
      end
      lat_shift   = 0;
      depth_shift = 0;
      lat_delta   = '0;
      depth_delta = '0;
      refresh     = '0;
      time_shift  = 0;
      foreach (records[i]) begin
        records[i] = '0;
        flips[i]   = '0;
      end
      foreach (hyst[q]) begin
        hyst[q] = '{default: '0};
      end
    endfunction

    function logic [31:0] hash(input hv_t hv);
      logic [31:0] words[$];
      for (int i = 0; i < FW_HASH_CONT; i++) begin
        if (sel_valid[i]) begin
          words.push_back((sel_cont[i] < NUM_CONT) ? hv[sel_cont[i]] : 32'h0);
        end
      end
      return crc_words(words);
    endfunction

    function int unsigned record_index(input hv_t hv);
      logic [31:0] crc;
      crc = hash(hv);
      return int'(crc & (FW_RECORDS - 1));
    endfunction

    function logic [15:0] signature(input hv_t hv);
      logic [31:0] crc;
      crc = hash(hv);
      return crc[31:16];
    endfunction

    function logic [29:0] stamp_of(input logic [TIME_W-1:0] now);
      return 30'((now >> time_shift) & STAMP_MASK);
    endfunction

    // Record as an access reads it: corrected, or zero after two flips
    function logic [63:0] seen(input int unsigned index);
      return ($countones(flips[index]) >= 2) ? 64'h0 : records[index];
    endfunction

    // Error event of an access that reads the word
    function ecc_t word_errors(input int unsigned word);
      ecc_t result;
      bit   found;
      result = '{default: '0};
      found  = 1'b0;
      for (int k = 0; k < PER_WORD; k++) begin
        int count;
        count = $countones(flips[word*PER_WORD+k]);
        if (count == 1) begin
          result.corrected = 1'b1;
        end
        if (count == 2) begin
          result.uncorrected = 1'b1;
          if (!found) begin
            result.syndrome = 10'(flip_syndrome(REC_W, word_t'(flips[word*PER_WORD+k])));
            found = 1'b1;
          end
        end
      end
      for (int k = 0; k < PER_WORD; k++) begin
        if (!found && $countones(flips[word*PER_WORD+k]) == 1) begin
          result.syndrome = 10'(flip_syndrome(REC_W, word_t'(flips[word*PER_WORD+k])));
          found = 1'b1;
        end
      end
      result.valid = result.corrected || result.uncorrected;
      result.addr  = 16'(word);
      return result;
    endfunction

    // A write of the word stores every record as it was seen, with new check bits
    function void write_back(input int unsigned word);
      for (int k = 0; k < PER_WORD; k++) begin
        records[word*PER_WORD+k] = seen(word * PER_WORD + k);
        flips[word*PER_WORD+k]   = '0;
      end
    endfunction

    // -------------------------------------------------------------------------
    // Frame
    // -------------------------------------------------------------------------
    function frame_result_t frame(input frame_t f, output ecc_t ecc);
      frame_result_t          result;
      logic            [31:0] crc;
      int unsigned            index;
      int unsigned            word;
      logic            [15:0] sig;
      longint unsigned        latency;
      longint unsigned        lat32;
      longint unsigned        lat33;
      logic            [ 7:0] lat_bucket;
      logic            [ 7:0] depth_bucket;
      logic            [29:0] t;
      logic            [63:0] record;
      longint unsigned        metric;
      longint unsigned        high;
      longint unsigned        low;

      result.reasons = '0;
      crc = hash(f.hv);
      index = int'(crc & (FW_RECORDS - 1));
      word = index / PER_WORD;
      sig = crc[31:16];
      latency = (longint'(f.now) - longint'(f.ig_ts)) & TS_MASK;
      lat32 = (latency > LAT_MAX) ? LAT_MAX : latency;
      lat33 = (latency > LAT_MAX) ? LAT_MAX + 1 : latency;
      lat_bucket = (lat_shift >= 32) ? 8'd0 : saturate_bucket(lat32 >> lat_shift);
      depth_bucket = saturate_bucket(longint'(f.deq_depth) >> depth_shift);
      t = stamp_of(f.now);

      ecc = word_errors(word);
      record = seen(index);
      if (!record[63]) begin
        result.reasons[R_NEW] = 1'b1;
      end else if (record[61:46] != sig) begin
        result.reasons[R_EVICT] = 1'b1;
      end else begin
        if (lat_delta != 0 && bucket_distance(lat_bucket, record[45:38]) >= lat_delta) begin
          result.reasons[R_LAT] = 1'b1;
        end
        if (depth_delta != 0 && bucket_distance(depth_bucket, record[37:30]) >= depth_delta) begin
          result.reasons[R_DEPTH] = 1'b1;
        end
        if (record[62] || (refresh != 0 &&
            ((longint'(t) - longint'(record[29:0])) & STAMP_MASK) >= longint'(refresh))) begin
          result.reasons[R_REFRESH] = 1'b1;
        end
      end
      write_back(word);
      if (result.reasons != 0) begin
        records[index] = {1'b1, 1'b0, sig, lat_bucket, depth_bucket, t};
      end

      // Hysteresis of the queue
      if (hyst[f.qid].enable) begin
        metric = hyst[f.qid].depth_metric ? longint'(f.deq_depth) : lat33;
        high = 64'({hyst[f.qid].high32, hyst[f.qid].high});
        low = 64'({hyst[f.qid].low32, hyst[f.qid].low});
        if (!hyst[f.qid].state && metric >= high) begin
          hyst[f.qid].state = 1'b1;
          result.reasons[R_UP] = 1'b1;
        end else if (hyst[f.qid].state && metric <= low) begin
          hyst[f.qid].state = 1'b0;
          result.reasons[R_DOWN] = 1'b1;
        end
      end

      result.report = (result.reasons != 0);
      for (int r = 0; r < 8; r++) begin
        reason_count[r] += int'(result.reasons[r]);
      end
      return result;
    endfunction

    // -------------------------------------------------------------------------
    // Table access
    // -------------------------------------------------------------------------
    function read_result_t read_record(input int unsigned index, output ecc_t ecc);
      read_result_t result;
      int count;
      ecc = word_errors(index / PER_WORD);
      count = $countones(flips[index]);
      result.data = seen(index);
      result.single = (count == 1);
      result.double_error = (count >= 2);
      return result;
    endfunction

    function void write_record(input int unsigned index, input logic [63:0] data, output ecc_t ecc);
      ecc = word_errors(index / PER_WORD);
      write_back(index / PER_WORD);
      records[index] = data;
    endfunction

    // Ageing of every valid record of the word named by its first record
    function void scrub(input int unsigned index, input logic [TIME_W-1:0] now, output ecc_t ecc,
                        output bit single, output bit double_error);
      int unsigned word;
      logic [29:0] t;
      word = index / PER_WORD;
      ecc = word_errors(word);
      single = ecc.corrected;
      double_error = ecc.uncorrected;
      write_back(word);
      t = stamp_of(now);
      for (int k = 0; k < PER_WORD; k++) begin
        logic [63:0] record;
        record = records[word*PER_WORD+k];
        if (record[63] && ((longint'(t) - longint'(record[29:0])) & STAMP_MASK) >= AGE_LIMIT) begin
          records[word*PER_WORD+k][62] = 1'b1;
        end
      end
    endfunction

    function hyst_t read_hyst(input int unsigned qid);
      return hyst[qid];
    endfunction

    function void write_hyst(input int unsigned qid, input hyst_t value);
      hyst[qid] = value;
    endfunction
  endclass

endpackage
