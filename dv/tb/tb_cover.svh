// ============================================================================
// tb_cover.svh : cover points of the test plan
// ============================================================================

typedef class tb_env;

class tb_cover;

  localparam int PARSE_EDGES = 51;
  localparam int FORWARD_SPAN = 8;
  localparam int TABLE_WINDOW = 160;
  localparam int SCRUB_DENSE = 64;
  localparam int SCRUB_DEFAULT = 'h1000;
  localparam int STAGES = 6;
  localparam int SAL_REGS = 16384;

  // Model stage record fields, in the order of mi_dpi_cov_stage
  localparam int ST_ENABLED = 0;
  localparam int ST_EM_BANK = 1;
  localparam int ST_EM_WAY = 2;
  localparam int ST_TCM_ENTRY = 3;
  localparam int ST_TCM_MATCHES = 4;
  localparam int ST_OP_CODES = 5;
  localparam int ST_PREDS_ON = 6;
  localparam int ST_PREDS_OFF = 7;
  localparam int ST_SAL_INSTR = 8;
  localparam int ST_SAL_CMP = 9;
  localparam int ST_SAL_PRED = 10;
  localparam int ST_SAL_LO_OP = 11;
  localparam int ST_SAL_HI_OP = 12;
  localparam int ST_SAL_OUT = 13;
  localparam int ST_SAL_INDEX = 14;

  // Telemetry cases and parse ends of the model record
  localparam int TEL_INSERTED = 4;
  localparam int PARSE_NONE = -1;

  typedef enum int {
    ERR_RUNT,
    ERR_GIANT,
    ERR_SIDEBAND,
    ERR_KEEP_EARLY,
    ERR_KEEP_LATE,
    ERR_ABORT,
    ERR_TRUNCATED,
    ERR_PARSE,
    ERR_ECC_SINGLE,
    ERR_ECC_DOUBLE
  } error_kind_e;

  typedef enum int {
    DROP_TOKEN,
    DROP_FULL,
    DROP_OFF
  } drop_cause_e;

  typedef enum int {
    REFUSE_BUSY_CMD,
    REFUSE_BUSY_INDEX,
    REFUSE_BUSY_WDATA,
    REFUSE_PENDING_SWITCH,
    REFUSE_PENDING_CMD,
    REFUSE_PENDING_BANK,
    REFUSE_OTHER
  } refusal_e;

  typedef enum int {
    SLOT_FRAME,
    SLOT_TABLE,
    SLOT_SCRUB,
    SLOT_SWITCH,
    SLOT_EMPTY
  } slot_kind_e;

  typedef enum int {
    MAINT_TABLE,
    MAINT_SCRUB
  } maint_kind_e;

  typedef enum int {
    FILL_REPORTS,
    FILL_DELAY_LINE,
    FILL_HEADER_RESULTS
  } fill_fifo_e;

  // ==========================================================================
  // Sampled values
  // ==========================================================================

  int          insert_pos;
  int          insert_beat;
  int          insert_span;
  int          words;
  int          tel_case;
  int          in_length;
  bit          out_128;
  bit          out_129;
  bit          extra_beat;
  bit          truncated;
  int          parse_edge;
  int          parse_end;
  int          parse_class;
  int          em_way;
  int          tcm_matches;
  int          action_source;
  int          op_code;
  int          pred_on;
  int          pred_off;
  int          sal_instr;
  int          sal_outcome;
  int          sal_lo_op;
  int          sal_hi_op;
  int          sal_out;
  int          distance;
  int          reason;
  drop_cause_e drop_cause;
  error_kind_e error_kind;
  bit          stall_m;
  bit          stall_r;
  bit          stall_b;
  bit          stall_rd;
  slot_kind_e  slot_kind;
  maint_kind_e maint_kind;
  refusal_e    refusal;
  bit          refusal_last;
  bit          flip_on_write;
  int          flip_bits;
  int          flip_table;
  int          row_low_bits;
  int          row_high_bits;
  bit          flow_by_write;
  bit          flow_after_store;
  fill_fifo_e  fill_fifo;

  // ==========================================================================
  // Covergroups
  // ==========================================================================

  // Insertion point against the 128-byte beat
  covergroup cg_insertion;
    cp_position: coverpoint insert_pos {
      bins beat_start = {0};
      bins first_half = {[1 : 63]};
      bins second_half = {[64 : 123]};
      bins last_word = {[124 : 127]};
    }
    cp_beat: coverpoint insert_beat {
      bins first = {0};
      bins second = {1};
    }
    cp_span: coverpoint insert_span {
      bins no_words = {0};
      bins within_beat = {1};
      bins ends_on_boundary = {2};
      bins crosses_boundary = {3};
    }
  endgroup

  // Hop word count and telemetry case
  covergroup cg_words;
    cp_words: coverpoint words {bins count[] = {[0 : 12]};}
  endgroup

  covergroup cg_telemetry;
    cp_case: coverpoint tel_case {
      bins mismatch = {1};
      bins hop_exceeded = {2};
      bins mtu_exceeded = {3};
      bins inserted = {4};
    }
  endgroup

  // Received length classes and growth by insertion
  covergroup cg_length;
    cp_length: coverpoint in_length {
      bins below_runt = {[1 : 59]};
      bins runt_limit = {[60 : 63]};
      bins minimum = {64};
      bins one_beat = {[65 : 127]};
      bins full_beat = {128};
      bins two_beats = {[129 : 255]};
      bins window = {256};
      bins standard = {[257 : 1518]};
      bins jumbo = {[1519 : 9215]};
      bins jumbo_limit = {9216};
      bins giant = {[9217 : 16383]};
    }
  endgroup

  covergroup cg_growth;
    cp_out_128: coverpoint out_128 {bins grown_to_128 = {1};}
    cp_out_129: coverpoint out_129 {bins grown_to_129 = {1};}
    cp_extra_beat: coverpoint extra_beat {bins extra_beat = {1};}
    cp_truncated: coverpoint truncated {bins ends_in_headers = {1};}
  endgroup

  // Default parse program, edge by edge, and how parsing ended
  covergroup cg_parse_edge;
    cp_edge: coverpoint parse_edge {bins entry[] = {[0 : PARSE_EDGES - 1]};}
  endgroup

  covergroup cg_parse_end;
    cp_end: coverpoint parse_end {
      bins accepted = {0};
      bins truncated = {2};
      bins parse_error = {3, 4};
    }
  endgroup

  // Header class of every parse step
  covergroup cg_parse_class;
    cp_class: coverpoint parse_class {
      bins other = {0};
      bins ipv4 = {1};
      bins ipv6 = {2};
      bins udp = {3};
      bins tcp = {4};
      bins shim = {5};
      bins telemetry = {6};
    }
  endgroup

  // Lookups of each enabled stage
  covergroup cg_lookup;
    cp_em: coverpoint em_way {
      bins bank0_way0 = {0};
      bins bank0_way1 = {1};
      bins bank0_way2 = {2};
      bins bank0_way3 = {3};
      bins bank0_way4 = {4};
      bins bank1_way0 = {5};
      bins bank1_way1 = {6};
      bins bank1_way2 = {7};
      bins bank1_way3 = {8};
      bins bank1_way4 = {9};
      bins miss = {10};
    }
    cp_tcm: coverpoint tcm_matches {
      bins miss = {0};
      bins single = {1};
      bins several = {[2 : 64]};
    }
    cp_source: coverpoint action_source {
      bins exact = {0};
      bins ternary = {1};
      bins default_action = {2};
    }
  endgroup

  // Operations that executed, and predicates that enabled or held them
  covergroup cg_operation;
    cp_code: coverpoint op_code {
      bins nop = {0};
      bins set = {1};
      bins copy = {2};
      bins add = {3};
      bins sub = {4};
      bins shl = {5};
      bins shr = {6};
      bins min = {7};
      bins max = {8};
      bins ctrl = {9};
      bins reserved = {[10 : 15]};
    }
  endgroup

  covergroup cg_predicate;
    cp_enabled: coverpoint pred_on {
      bins unconditional = {0};
      bins hit = {1};
      bins miss = {2};
      bins predicate_bit = {[8 : 15]};
    }
    cp_held: coverpoint pred_off {
      bins hit = {1};
      bins miss = {2};
      bins never = {[3 : 7]};
      bins predicate_bit = {[8 : 15]};
    }
  endgroup

  // Stateful ALU instruction, compare outcome and updates
  covergroup cg_sal;
    cp_instr: coverpoint sal_instr {bins number[] = {[0 : 7]};}
    cp_outcome: coverpoint sal_outcome {
      bins always_true = {1};
      bins equal_false = {2};
      bins equal_true = {3};
      bins not_equal_false = {4};
      bins not_equal_true = {5};
      bins lower_false = {6};
      bins lower_true = {7};
      bins greater_equal_false = {8};
      bins greater_equal_true = {9};
      bins greater_false = {10};
      bins greater_true = {11};
      bins lower_equal_false = {12};
      bins lower_equal_true = {13};
      bins never_false = {14};
    }
    cp_lo_update: coverpoint sal_lo_op {
      bins keep = {0, 7};
      bins set = {1};
      bins add = {2};
      bins sub = {3};
      bins min = {4};
      bins max = {5};
      bins zero = {6};
    }
    cp_hi_update: coverpoint sal_hi_op {
      bins keep = {0, 7};
      bins set = {1};
      bins add = {2};
      bins sub = {3};
      bins min = {4};
      bins max = {5};
      bins zero = {6};
    }
    cp_output: coverpoint sal_out {
      bins old_lo = {0};
      bins new_lo = {1};
      bins old_hi = {2};
      bins new_hi = {3};
    }
  endgroup

  // Header-slot cycles between two frames on one stateful ALU register
  covergroup cg_forward;
    cp_distance: coverpoint distance {
      bins cycles[] = {[1 : FORWARD_SPAN]};
      bins from_array = {[FORWARD_SPAN + 1 : 32'h7FFF_FFFF]};
    }
  endgroup

  // Report reasons of the model and drop causes read from the counters
  covergroup cg_reason;
    cp_reason: coverpoint reason {
      bins latency_bucket = {0};
      bins depth_bucket = {1};
      bins new_flow = {2};
      bins eviction = {3};
      bins refresh = {4};
      bins upward = {5};
      bins downward = {6};
    }
  endgroup

  covergroup cg_drop;
    cp_cause: coverpoint drop_cause {
      bins token = {DROP_TOKEN};
      bins fifo_full = {DROP_FULL};
      bins disabled = {DROP_OFF};
    }
  endgroup

  covergroup cg_error;
    cp_kind: coverpoint error_kind {
      bins runt = {ERR_RUNT};
      bins giant = {ERR_GIANT};
      bins sideband = {ERR_SIDEBAND};
      bins keep_early = {ERR_KEEP_EARLY};
      bins keep_late = {ERR_KEEP_LATE};
      bins abort = {ERR_ABORT};
      bins truncated = {ERR_TRUNCATED};
      bins parse_error = {ERR_PARSE};
      bins ecc_single = {ERR_ECC_SINGLE};
      bins ecc_double = {ERR_ECC_DOUBLE};
    }
  endgroup

  // Valid held against a low ready on each output
  covergroup cg_backpressure;
    cp_m_axis: coverpoint stall_m {bins stalled = {1};}
    cp_r_axis: coverpoint stall_r {bins stalled = {1};}
    cp_axil_b: coverpoint stall_b {bins stalled = {1};}
    cp_axil_r: coverpoint stall_rd {bins stalled = {1};}
  endgroup

  // Access refused in the earliest reachable or the last cycle of a
  // pending command
  covergroup cg_refuse;
    cp_access: coverpoint refusal {
      bins table_cmd_busy = {REFUSE_BUSY_CMD};
      bins table_index_busy = {REFUSE_BUSY_INDEX};
      bins table_wdata_busy = {REFUSE_BUSY_WDATA};
      bins switch_pending = {REFUSE_PENDING_SWITCH};
      bins table_cmd_pending = {REFUSE_PENDING_CMD};
      bins bank_write_pending = {REFUSE_PENDING_BANK};
    }
    cp_cycle: coverpoint refusal_last {bins earliest = {0}; bins last = {1};}
    cx_access_cycle: cross cp_access, cp_cycle;
  endgroup

  // Bit flips meeting a table write or frame reads of their word
  covergroup cg_ecc_race;
    cp_meeting: coverpoint flip_on_write {bins frame_read = {0}; bins table_write = {1};}
    cp_flips: coverpoint flip_bits {bins single = {1}; bins double = {2};}
    cx_meeting_flips: cross cp_meeting, cp_flips;
  endgroup

  // Bit flips meeting a table write of their word, by table
  covergroup cg_ecc_table;
    cp_table: coverpoint flip_table {
      bins exact_match = {0};
      bins ternary_result = {2};
      bins action_program = {3};
      bins flow_record = {5};
    }
    cp_flips: coverpoint flip_bits {bins single = {1}; bins double = {2};}
    cx_table_flips: cross cp_table, cp_flips;
  endgroup

  // Errors in another record of the word a flow-record write merges into
  covergroup cg_ecc_flow_word;
    cp_flips: coverpoint flip_bits {bins single = {1}; bins double = {2};}
  endgroup

  // Flips in two ways of one exact-match row, by the lower and the upper way
  covergroup cg_ecc_em_row;
    cp_low: coverpoint row_low_bits {bins single = {1}; bins double = {2};}
    cp_high: coverpoint row_high_bits {bins single = {1}; bins double = {2};}
    cx_low_high: cross cp_low, cp_high;
  endgroup

  // Flips in two ways of a bank 1 row, met by the scrub walk
  covergroup cg_ecc_em_scrub;
    cp_low: coverpoint row_low_bits {bins single = {1}; bins double = {2};}
    cp_high: coverpoint row_high_bits {bins single = {1}; bins double = {2};}
    cx_low_high: cross cp_low, cp_high;
  endgroup

  // Flip in another record of a flow-record word, in the cycle in which a
  // frame or a table write stores the word or in the cycle after
  covergroup cg_ecc_flow_race;
    cp_access: coverpoint flow_by_write {bins frame = {0}; bins table_write = {1};}
    cp_cycle: coverpoint flow_after_store {bins store = {0}; bins after = {1};}
    cp_flips: coverpoint flip_bits {bins single = {1}; bins double = {2};}
    cx_meeting: cross cp_access, cp_cycle, cp_flips;
  endgroup

  // Report FIFO, delay line and header-result FIFO at their depth
  covergroup cg_fifo_full;
    cp_fifo: coverpoint fill_fifo {
      bins report_fifo = {FILL_REPORTS};
      bins delay_line = {FILL_DELAY_LINE};
      bins header_results = {FILL_HEADER_RESULTS};
    }
  endgroup

  // What the header path held when a reset arrived
  covergroup cg_reset;
    cp_slot: coverpoint slot_kind {
      bins frame = {SLOT_FRAME};
      bins table_command = {SLOT_TABLE};
      bins scrub = {SLOT_SCRUB};
      bins bank_switch = {SLOT_SWITCH};
      bins empty = {SLOT_EMPTY};
    }
  endgroup

  // Maintenance met by frames at the input: a table command, and a whole
  // scrub interval at the reset value
  covergroup cg_maintenance;
    cp_kind: coverpoint maint_kind {
      bins table_command = {MAINT_TABLE};
      bins scrub_default = {MAINT_SCRUB};
    }
  endgroup

  `include "tb_cover_sink.svh"

  // ==========================================================================
  // Testbench state behind the samples
  // ==========================================================================

  longint      last_slot           [int];
  int          classes_parsed      [8];
  int          words_inserted      [13];
  bit          fill_was_full       [3];
  int          fill_reached        [3];
  int          fill_peak           [3];
  int          fill_now            [3];
  bit          prev_rst_n;
  bit   [15:0] read_addr           [$];
  longint      table_cycle;
  bit          table_open;
  longint      switch_cycle;
  bit          switch_open;
  bit          scrub_enabled;
  int          scrub_interval;
  bit          table_met;
  int          scrub_traffic;

  function new();
    cg_insertion     = new();
    cg_words         = new();
    cg_telemetry     = new();
    cg_length        = new();
    cg_growth        = new();
    cg_parse_edge    = new();
    cg_parse_end     = new();
    cg_parse_class   = new();
    cg_lookup        = new();
    cg_operation     = new();
    cg_predicate     = new();
    cg_sal           = new();
    cg_forward       = new();
    cg_reason        = new();
    cg_drop          = new();
    cg_error         = new();
    cg_backpressure  = new();
    cg_reset         = new();
    cg_maintenance   = new();
    cg_refuse        = new();
    cg_ecc_race      = new();
    cg_ecc_table     = new();
    cg_ecc_flow_word = new();
    cg_ecc_em_row    = new();
    cg_ecc_flow_race = new();
    cg_ecc_em_scrub  = new();
    cg_fifo_full     = new();
    cg_report_beats  = new();
    cg_sink_export   = new();
    cg_sink_outcome  = new();
    scrub_interval   = SCRUB_DEFAULT;
    if (mi_dpi_cov_parse_edges() != PARSE_EDGES) begin
      tb_error($sformatf("cover: default parse graph has %0d entries, the plan %0d",
                         mi_dpi_cov_parse_edges(), PARSE_EDGES));
    end
  endfunction

  // --------------------------------------------------------------------------
  // Model result of one frame, right after frame_end
  // --------------------------------------------------------------------------
  function void sample_frame(tb_frame frame, bit discarded);
    int rx = mi_dpi_cov_rx();
    int beats = frame.acc_keep.size();
    int out_length;
    int end_kind;

    // Errors
    if (rx[1] || discarded) sample_error(ERR_RUNT);
    if (rx[2]) sample_error(ERR_GIANT);
    if (rx[0]) sample_error(ERR_SIDEBAND);
    if (rx[3]) sample_error(mi_dpi_out_bypass() != 0 ? ERR_KEEP_EARLY : ERR_KEEP_LATE);
    if (rx[4]) sample_error(ERR_ABORT);
    if (mi_dpi_out_truncated() != 0) sample_error(ERR_TRUNCATED);
    if (mi_dpi_out_parse_err() != 0) sample_error(ERR_PARSE);

    // Lengths
    if (beats > 0) begin
      in_length = frame.aborted ? 128 * beats : 128 * (beats - 1) + popcount(
          frame.acc_keep[beats-1]);
      if (in_length > 16383) in_length = 16383;
      cg_length.sample();
    end
    if (discarded) begin
      return;
    end
    out_length = mi_dpi_out_len();
    tel_case   = mi_dpi_cov_tel_case();
    out_128    = tel_case == TEL_INSERTED && out_length == 128;
    out_129    = tel_case == TEL_INSERTED && out_length == 129 && in_length <= 128;
    extra_beat = (out_length + BUS_BYTES - 1) / BUS_BYTES > (in_length + BUS_BYTES - 1) / BUS_BYTES;
    truncated  = mi_dpi_out_truncated() != 0;
    if (out_128 || out_129 || extra_beat || truncated) begin
      cg_growth.sample();
    end

    // Telemetry
    if (tel_case != 0) begin
      cg_telemetry.sample();
    end
    if (tel_case == TEL_INSERTED) begin
      int offset = mi_dpi_cov_insert_off();
      words       = mi_dpi_out_words();
      insert_pos  = offset % BUS_BYTES;
      insert_beat = offset / BUS_BYTES;
      if (words == 0) begin
        insert_span = 0;
      end else if (insert_pos + 4 * words < BUS_BYTES) begin
        insert_span = 1;
      end else if (insert_pos + 4 * words == BUS_BYTES) begin
        insert_span = 2;
      end else begin
        insert_span = 3;
      end
      cg_words.sample();
      cg_insertion.sample();
      if (words >= 0 && words <= 12) words_inserted[words]++;
    end

    // Parse
    end_kind = mi_dpi_cov_parse_end();
    if (end_kind != PARSE_NONE) begin
      parse_end = end_kind;
      cg_parse_end.sample();
      for (int step = 0; step < mi_dpi_cov_parse_steps(); step++) begin
        parse_edge = mi_dpi_cov_parse_edge(step);
        if (parse_edge >= 0) cg_parse_edge.sample();
        parse_class = mi_dpi_cov_parse_class(step);
        if (parse_class >= 0) begin
          cg_parse_class.sample();
          classes_parsed[parse_class]++;
        end
      end
    end

    // Stages
    for (int stage = 0; stage < STAGES; stage++) begin
      if (mi_dpi_cov_stage(stage, ST_ENABLED) != 0) begin
        sample_stage(stage, frame);
      end
    end

    // Reasons
    for (int bit_index = 0; bit_index < 7; bit_index++) begin
      if (frame.exp_reasons[bit_index]) begin
        reason = bit_index;
        cg_reason.sample();
      end
    end
    sample_sink(frame);
  endfunction

  function void sample_stage(int stage, tb_frame frame);
    int bank = mi_dpi_cov_stage(stage, ST_EM_BANK);
    int codes = mi_dpi_cov_stage(stage, ST_OP_CODES);
    int on = mi_dpi_cov_stage(stage, ST_PREDS_ON);
    int off = mi_dpi_cov_stage(stage, ST_PREDS_OFF);
    int key;

    em_way      = bank < 0 ? 10 : 5 * bank + mi_dpi_cov_stage(stage, ST_EM_WAY);
    tcm_matches = mi_dpi_cov_stage(stage, ST_TCM_MATCHES);
    if (bank >= 0) begin
      action_source = 0;
    end else if (mi_dpi_cov_stage(stage, ST_TCM_ENTRY) >= 0) begin
      action_source = 1;
    end else begin
      action_source = 2;
    end
    cg_lookup.sample();

    for (int code = 0; code < 16; code++) begin
      if (codes[code]) begin
        op_code = code;
        cg_operation.sample();
      end
    end
    for (int pred = 0; pred < 16; pred++) begin
      pred_on  = on[pred] ? pred : -1;
      pred_off = off[pred] ? pred : -1;
      if (on[pred] || off[pred]) cg_predicate.sample();
    end

    sal_instr = mi_dpi_cov_stage(stage, ST_SAL_INSTR);
    if (sal_instr < 0) begin
      return;
    end
    sal_outcome = 2 * mi_dpi_cov_stage(stage, ST_SAL_CMP) + mi_dpi_cov_stage(stage, ST_SAL_PRED);
    sal_lo_op   = mi_dpi_cov_stage(stage, ST_SAL_LO_OP);
    sal_hi_op   = mi_dpi_cov_stage(stage, ST_SAL_HI_OP);
    sal_out     = mi_dpi_cov_stage(stage, ST_SAL_OUT);
    cg_sal.sample();

    // Distance from the last frame on the same register of this stage
    key = stage * SAL_REGS + mi_dpi_cov_stage(stage, ST_SAL_INDEX);
    if (last_slot.exists(key)) begin
      longint gap = frame.decide_cycle - last_slot[key];
      distance = gap > longint'(32'h7FFF_FFFF) ? 32'h7FFF_FFFF : int'(gap);
      if (distance > 0) cg_forward.sample();
    end
    last_slot[key] = frame.decide_cycle;
  endfunction

  function void sample_error(error_kind_e kind);
    error_kind = kind;
    cg_error.sample();
  endfunction

  // --------------------------------------------------------------------------
  // Register writes as they complete, before the environment acts on them
  // --------------------------------------------------------------------------
  function void sample_write(tb_axil_req req, longint c, bit sweep_done);
    if (req.resp != RESP_OKAY) begin
      return;
    end
    case (req.addr)
      REG_TBL_CMD: begin
        table_open  = sweep_done;
        table_cycle = c;
        table_met   = 1'b0;
      end
      REG_BANK_SWITCH: begin
        if (req.data[0]) begin
          switch_open  = 1'b1;
          switch_cycle = c;
        end
      end
      REG_CTRL: scrub_enabled = req.data[2];
      REG_SCRUB_INTERVAL: scrub_interval = req.data[15:0] < 16 ? 16 : int'(req.data[15:0]);
      default: ;
    endcase
  endfunction

  function void sample_read(bit [15:0] addr, bit [31:0] data, bit [1:0] resp);
    if (resp != RESP_OKAY) begin
      return;
    end
    case (addr)
      REG_IRQ_STATUS: begin
        if (data[0]) sample_error(ERR_ECC_SINGLE);
        if (data[1]) sample_error(ERR_ECC_DOUBLE);
      end
      REG_ECC_UNCORR: if (data != 0) sample_error(ERR_ECC_DOUBLE);
      REG_TBL_STATUS: begin
        if (data[2]) sample_error(ERR_ECC_SINGLE);
        if (data[3]) sample_error(ERR_ECC_DOUBLE);
        if (!data[TBL_STATUS_BUSY]) table_open = 1'b0;
      end
      REG_STATUS: if (!data[STATUS_SWITCH_PENDING]) switch_open = 1'b0;
      REG_RPT_DROP_TOKEN: if (data != 0) sample_drop(DROP_TOKEN);
      REG_RPT_DROP_FULL: if (data != 0) sample_drop(DROP_FULL);
      REG_RPT_DROP_OFF: if (data != 0) sample_drop(DROP_OFF);
      default: ;
    endcase
  endfunction

  // pending is 0 for a table command and 1 for a bank switch
  function void sample_refuse(int pending, bit [15:0] addr, bit last_cycle);
    if (pending == 0) begin
      case (addr)
        REG_TBL_CMD:   refusal = REFUSE_BUSY_CMD;
        REG_TBL_INDEX: refusal = REFUSE_BUSY_INDEX;
        REG_TBL_WDATA: refusal = REFUSE_BUSY_WDATA;
        default:       refusal = REFUSE_OTHER;
      endcase
    end else begin
      case (addr)
        REG_BANK_SWITCH: refusal = REFUSE_PENDING_SWITCH;
        REG_TBL_CMD:     refusal = REFUSE_PENDING_CMD;
        default:         refusal = REFUSE_PENDING_BANK;
      endcase
    end
    refusal_last = last_cycle;
    cg_refuse.sample();
  endfunction

  function void sample_ecc_race(bit on_write, int flips);
    flip_on_write = on_write;
    flip_bits     = flips;
    cg_ecc_race.sample();
  endfunction

  function void sample_ecc_race_table(int table_code, bit on_write, int flips);
    flip_table = table_code;
    flip_bits  = flips;
    if (on_write) cg_ecc_table.sample();
    else cg_ecc_flow_word.sample();
  endfunction

  function void sample_ecc_em_row(int low_flips, int high_flips);
    row_low_bits  = low_flips;
    row_high_bits = high_flips;
    cg_ecc_em_row.sample();
  endfunction

  function void sample_ecc_em_scrub(int low_flips, int high_flips);
    row_low_bits  = low_flips;
    row_high_bits = high_flips;
    cg_ecc_em_scrub.sample();
  endfunction

  function void sample_ecc_flow_race(bit by_write, bit after_store, int flips);
    flow_by_write    = by_write;
    flow_after_store = after_store;
    flip_bits        = flips;
    cg_ecc_flow_race.sample();
  endfunction

  // Used counts of the three FIFOs, sampled once each time one fills up.
  // The report FIFO counts beats, with those reserved for admitted reports.
  function void sample_fill(int reports, int beats, int results);
    int used [3];
    int depth[3];
    used  = '{reports, beats, results};
    depth = '{mi_pkg::RPT_FIFO_BEATS, mi_pkg::DL_BEATS, mi_pkg::HRF_DEPTH};
    foreach (used[k]) begin
      bit full = used[k] >= depth[k];
      fill_now[k] = used[k];
      if (used[k] > fill_peak[k]) fill_peak[k] = used[k];
      if (full && !fill_was_full[k]) begin
        fill_fifo = fill_fifo_e'(k);
        fill_reached[k]++;
        cg_fifo_full.sample();
      end
      fill_was_full[k] = full;
    end
  endfunction

  function void sample_drop(drop_cause_e cause);
    drop_cause = cause;
    cg_drop.sample();
  endfunction

  // --------------------------------------------------------------------------
  // One clock edge, ahead of the agents and the environment
  // --------------------------------------------------------------------------
  function void step(tb_env env, longint c, bit rst_n, bit m_valid, bit m_ready, bit r_valid,
                     bit r_ready, bit b_valid, bit b_ready, bit ar_valid, bit ar_ready,
                     bit [15:0] ar_addr, bit rd_valid, bit rd_ready, bit [31:0] rd_data,
                     bit [1:0] rd_resp);
    if (!rst_n) begin
      if (prev_rst_n) begin
        sample_reset(env, c);
      end
      prev_rst_n = 1'b0;
      return;
    end
    prev_rst_n = 1'b1;

    stall_m  = m_valid && !m_ready;
    stall_r  = r_valid && !r_ready;
    stall_b  = b_valid && !b_ready;
    stall_rd = rd_valid && !rd_ready;
    if (stall_m || stall_r || stall_b || stall_rd) begin
      cg_backpressure.sample();
    end

    sample_maintenance(env);

    if (rd_valid && rd_ready && read_addr.size() > 0) begin
      sample_read(read_addr.pop_front(), rd_data, rd_resp);
    end
    if (ar_valid && ar_ready) begin
      read_addr.push_back(ar_addr);
    end
  endfunction

  function void sample_maintenance(tb_env env);
    if (table_open && !table_met && env.tm.valid) begin
      table_met  = 1'b1;
      maint_kind = MAINT_TABLE;
      cg_maintenance.sample();
    end
    if (scrub_enabled && scrub_interval == SCRUB_DEFAULT && env.tm.valid && !env.sweep_wait) begin
      scrub_traffic++;
      if (scrub_traffic == scrub_interval) begin
        scrub_traffic = 0;
        maint_kind    = MAINT_SCRUB;
        cg_maintenance.sample();
      end
    end else begin
      scrub_traffic = 0;
    end
  endfunction

  // Every slot kind found in flight at the first cycle of a reset
  function void sample_reset(tb_env env, longint c);
    bit found = 1'b0;
    foreach (env.to_sample[i]) begin
      if (env.to_sample[i].decided) found = 1'b1;
    end
    if (found) begin
      slot_kind = SLOT_FRAME;
      cg_reset.sample();
    end
    if (table_open && c - table_cycle < longint'(TABLE_WINDOW)) begin
      slot_kind = SLOT_TABLE;
      cg_reset.sample();
      found = 1'b1;
    end
    if (scrub_enabled && scrub_interval <= SCRUB_DENSE && !env.sweep_wait) begin
      slot_kind = SLOT_SCRUB;
      cg_reset.sample();
      found = 1'b1;
    end
    if (switch_open && c - switch_cycle < longint'(TABLE_WINDOW)) begin
      slot_kind = SLOT_SWITCH;
      cg_reset.sample();
      found = 1'b1;
    end
    if (!found && !env.sweep_wait && env.quiet()) begin
      slot_kind = SLOT_EMPTY;
      cg_reset.sample();
    end

    // The reset clears the registers and the state behind the distances
    last_slot.delete();
    read_addr.delete();
    table_open     = 1'b0;
    switch_open    = 1'b0;
    scrub_enabled  = 1'b0;
    scrub_interval   = SCRUB_DEFAULT;
    scrub_traffic  = 0;
  endfunction

endclass
