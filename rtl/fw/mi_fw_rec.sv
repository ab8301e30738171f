// =============================================================================
// mi_fw_rec.sv : flow record array with read-modify-write and forwarding
// =============================================================================

module mi_fw_rec
  import mi_pkg::*;
  import mi_secded_pkg::*;
  import mi_fw_pkg::*;
#(
    parameter  int RECORDS  = FW_RECORDS,
    parameter  int SIG_W    = FW_SIG_W,
    parameter  int BUCKET_W = FW_BUCKET_W,
    parameter  int STAMP_W  = FW_STAMP_W,
    localparam int IDX_W    = $clog2(RECORDS),
    localparam int REC_W    = 2 + SIG_W + 2 * BUCKET_W + STAMP_W
) (
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    // Access, cycle R
    input  fw_access_e                         i_kind,
    input  logic            [       IDX_W-1:0] i_index,
    // Operands of that access, cycle R + 3
    input  logic            [       SIG_W-1:0] i_signature,
    input  logic            [    BUCKET_W-1:0] i_lat_bucket,
    input  logic            [    BUCKET_W-1:0] i_depth_bucket,
    input  logic            [     STAMP_W-1:0] i_stamp,
    input  logic            [       REC_W-1:0] i_wdata,
    // Configuration
    input  logic            [    BUCKET_W-1:0] i_lat_delta,
    input  logic            [    BUCKET_W-1:0] i_depth_delta,
    input  logic            [     STAMP_W-1:0] i_refresh,
    // Result, cycle R + 4, before its register
    output fw_rec_reasons_t                    o_reasons,
    output logic            [       REC_W-1:0] o_record,
    output logic                               o_ecc_single,
    output logic                               o_ecc_double,
    // Reset sweep and errors
    input  logic                               i_sweep_active,
    input  logic            [SWEEP_ADDR_W-1:0] i_sweep_addr,
    output ecc_event_t                         o_ecc
);

  localparam int WORDS = RECORDS / FW_PER_WORD;
  localparam int ADDR_W = IDX_W - FW_SLOT_W;
  localparam int REC_CODE_W = secded_code_width(REC_W);
  localparam int CHECK_W = secded_check_width(REC_W);
  localparam int CODE_W = FW_PER_WORD * REC_CODE_W;
  localparam int HIST = 3;
  localparam int SEL = 3;  // cycles from the access to its select
  localparam int ECC_ADDR_W = $bits(o_ecc.addr);
  localparam int ECC_SYNDROME_W = $bits(o_ecc.syndrome);
  localparam int AGE_BIT = STAMP_W - 1;

  typedef struct packed {
    logic                valid;
    logic                refresh_due;
    logic [SIG_W-1:0]    signature;
    logic [BUCKET_W-1:0] lat_bucket;
    logic [BUCKET_W-1:0] depth_bucket;
    logic [STAMP_W-1:0]  stamp;
  } record_t;

  typedef record_t [FW_PER_WORD-1:0] word_t;
  typedef logic [ADDR_W-1:0] addr_t;
  typedef logic [FW_SLOT_W-1:0] slot_t;
  typedef logic [FW_PER_WORD-1:0] mask_t;

  // Record against the access fields, up to the compares
  typedef struct packed {
    logic                valid;
    logic                refresh_due;
    logic                sig_equal;
    logic [BUCKET_W-1:0] lat_diff;
    logic [BUCKET_W-1:0] depth_diff;
    logic [STAMP_W-1:0]  elapsed;
  } compare_t;

  typedef struct packed {
    word_t                               word;
    mask_t                               single;
    mask_t                               double_error;
    logic [FW_PER_WORD-1:0][CHECK_W-1:0] syndrome;
  } fetch_t;

  typedef struct packed {
    addr_t addr;
    word_t word;
    mask_t replaced;
    mask_t due_set;
  } write_t;

  typedef struct packed {
    fw_access_e kind;
    addr_t      addr;
    slot_t      slot;
    word_t      word;
    logic       forward;
    record_t    replacement;
    compare_t   keep;
    compare_t   prior;
    mask_t      aged_keep;
    logic       aged_prior;
    logic       ecc_single;
    logic       ecc_double;
  } exec_t;

  function automatic logic writes(input fw_access_e kind);
    return (kind == FW_ACC_FRAME) || (kind == FW_ACC_WRITE) || (kind == FW_ACC_SCRUB);
  endfunction

  function automatic logic [BUCKET_W-1:0] distance(input logic [BUCKET_W-1:0] a,
                                                   input logic [BUCKET_W-1:0] b);
    return (a >= b) ? a - b : b - a;
  endfunction

  function automatic compare_t compare_record(
      input record_t record, input logic [SIG_W-1:0] signature,
      input logic [BUCKET_W-1:0] lat_bucket, input logic [BUCKET_W-1:0] depth_bucket,
      input logic [STAMP_W-1:0] stamp);
    compare_t result;
    result.valid       = record.valid;
    result.refresh_due = record.refresh_due;
    result.sig_equal   = (record.signature == signature);
    result.lat_diff    = distance(lat_bucket, record.lat_bucket);
    result.depth_diff  = distance(depth_bucket, record.depth_bucket);
    result.elapsed     = stamp - record.stamp;
    return result;
  endfunction

  function automatic fw_rec_reasons_t evaluate(
      input compare_t compare, input logic [BUCKET_W-1:0] lat_delta,
      input logic [BUCKET_W-1:0] depth_delta, input logic [STAMP_W-1:0] refresh);
    fw_rec_reasons_t reasons;
    reasons = '0;
    if (!compare.valid) begin
      reasons.new_flow = 1'b1;
    end else if (!compare.sig_equal) begin
      reasons.evict = 1'b1;
    end else begin
      reasons.latency = (lat_delta != '0) && (compare.lat_diff >= lat_delta);
      reasons.depth   = (depth_delta != '0) && (compare.depth_diff >= depth_delta);
      reasons.refresh = compare.refresh_due || ((refresh != '0) && (compare.elapsed >= refresh));
    end
    return reasons;
  endfunction

  // ===========================================================================
  // Array
  // ===========================================================================
  logic               ram_rd_en;
  logic               ram_wr_en;
  addr_t              ram_wr_addr;
  logic  [CODE_W-1:0] ram_wr_code;
  logic  [CODE_W-1:0] ram_rd_code;

  // The RAM registers its ports per group of tiles, so the address reaches
  // the tiles in cycle R + 1 and the write port is driven one cycle ahead.
  // The tiles are read at the edge that ends cycle R + 1, and the word
  // selected across the tile rows is registered at the end of cycle R + 2.
  assign ram_rd_en = (i_kind != FW_ACC_NONE);

  mi_ram_2p #(
      .WORDS       (WORDS),
      .WIDTH       (CODE_W),
      .INPUT_STAGE (1'b1),
      .OUTPUT_STAGE(1'b1)
  ) u_ram (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_rd_en  (ram_rd_en),
      .i_rd_addr(i_index[IDX_W-1:FW_SLOT_W]),
      .o_rd_data(ram_rd_code),
      .i_wr_en  (ram_wr_en),
      .i_wr_addr(ram_wr_addr),
      .i_wr_data(ram_wr_code)
  );

  // ===========================================================================
  // Access in the RAM, cycles R + 1 to R + 3
  // ===========================================================================
  // kind_r[n] and index_r[n] hold the access n cycles after it was on the
  // ports. Only the kind is reset.
  fw_access_e [          SEL:1]              kind_r;
  logic       [          SEL:1][  IDX_W-1:0] index_r;
  fetch_t                                    fetch;
  word_t                                     corrected;
  mask_t                                     dec_single;
  mask_t                                     dec_double;
  logic       [FW_PER_WORD-1:0][CHECK_W-1:0] dec_syndrome;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      kind_r <= {SEL{FW_ACC_NONE}};
    end else begin
      kind_r[1] <= i_kind;
      for (int s = 2; s <= SEL; s++) begin
        kind_r[s] <= kind_r[s-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    index_r[1] <= i_index;
    for (int s = 2; s <= SEL; s++) begin
      index_r[s] <= index_r[s-1];
    end
  end

  // The word is decoded in the select cycle. A record with an uncorrectable
  // error reads as all zero, that is invalid, and is written back that way by
  // the next access that writes its word.
  for (genvar k = 0; k < FW_PER_WORD; k++) begin : g_dec
    mi_secded_dec #(
        .DATA_W(REC_W)
    ) u_dec (
        .i_code    (ram_rd_code[k*REC_CODE_W+:REC_CODE_W]),
        .o_data    (corrected[k]),
        .o_single  (dec_single[k]),
        .o_double  (dec_double[k]),
        .o_syndrome(dec_syndrome[k])
    );
  end

  always_comb begin
    fetch.single       = dec_single;
    fetch.double_error = dec_double;
    fetch.syndrome     = dec_syndrome;
    for (int k = 0; k < FW_PER_WORD; k++) begin
      fetch.word[k] = dec_double[k] ? '0 : corrected[k];
    end
  end

  // ===========================================================================
  // Writes in flight
  // ===========================================================================
  // wr_r is on the RAM write port in this cycle. A read misses every write
  // from the one in its own cycle on, and finds them in the history in its
  // select cycle. The oldest of them, HIST - 1 cycles back, was on the port
  // in the cycle in which the tiles were read.
  logic   wr_valid_r;
  write_t wr_r;
  logic   wr_valid_nxt;
  write_t wr_nxt;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_valid_r <= 1'b0;
    end else begin
      wr_valid_r <= wr_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    wr_r <= wr_nxt;
  end

  // ===========================================================================
  // Select, cycle R + 3
  // ===========================================================================
  // Newest write wins. The access one ahead is still executing, so a match
  // with it is flagged here and taken from wr_r in the execute cycle.
  fw_access_e                                sel_kind;
  logic                                      exec_valid_r;
  exec_t                                     exec_r;
  exec_t                                     exec_nxt;
  addr_t                                     sel_addr;
  slot_t                                     sel_slot;
  word_t                                     sel_word;
  logic                                      sel_hit;
  logic                                      sel_forward;
  logic       [FW_PER_WORD-1:0][STAMP_W-1:0] elapsed;
  record_t                                   own_replacement;
  mask_t                                     ecc_single_seen;
  mask_t                                     ecc_double_seen;
  ecc_event_t                                ecc_nxt;
  ecc_event_t                                ecc_r;

  assign sel_kind = kind_r[SEL];
  assign sel_addr = index_r[SEL][IDX_W-1:FW_SLOT_W];
  assign sel_slot = index_r[SEL][FW_SLOT_W-1:0];

  mi_write_history #(
      .KEY_W (ADDR_W),
      .DATA_W($bits(word_t)),
      .DEPTH (HIST)
  ) u_history (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_wr_valid(wr_valid_r),
      .i_wr_key  (wr_r.addr),
      .i_wr_data (wr_r.word),
      .i_rd_key  (sel_addr),
      .i_rd_data (fetch.word),
      .o_rd_data (sel_word),
      .o_rd_hit  (sel_hit)
  );

  assign sel_forward = exec_valid_r && writes(exec_r.kind) && (exec_r.addr == sel_addr);

  always_comb begin
    for (int k = 0; k < FW_PER_WORD; k++) begin
      elapsed[k] = i_stamp - sel_word[k].stamp;
    end
  end

  always_comb begin
    own_replacement              = '0;
    own_replacement.valid        = 1'b1;
    own_replacement.signature    = i_signature;
    own_replacement.lat_bucket   = i_lat_bucket;
    own_replacement.depth_bucket = i_depth_bucket;
    own_replacement.stamp        = i_stamp;
  end

  // Both the word as the access ahead found it and that access's own record
  // are compared now, so the execute cycle only chooses between them.
  always_comb begin
    exec_nxt = '0;
    exec_nxt.kind = sel_kind;
    exec_nxt.addr = sel_addr;
    exec_nxt.slot = sel_slot;
    exec_nxt.word = sel_word;
    exec_nxt.forward = sel_forward;
    exec_nxt.replacement = (sel_kind == FW_ACC_WRITE) ? record_t'(i_wdata) : own_replacement;
    exec_nxt.keep =
        compare_record(sel_word[sel_slot], i_signature, i_lat_bucket, i_depth_bucket, i_stamp);
    exec_nxt.prior =
        compare_record(exec_r.replacement, i_signature, i_lat_bucket, i_depth_bucket, i_stamp);
    for (int k = 0; k < FW_PER_WORD; k++) begin
      exec_nxt.aged_keep[k] = elapsed[k][AGE_BIT];
    end
    exec_nxt.aged_prior = exec_nxt.prior.elapsed[AGE_BIT];
    exec_nxt.ecc_single = ecc_single_seen[sel_slot];
    exec_nxt.ecc_double = ecc_double_seen[sel_slot];
    if (sel_kind == FW_ACC_SCRUB) begin
      exec_nxt.ecc_single = |ecc_single_seen;
      exec_nxt.ecc_double = |ecc_double_seen;
    end
  end

  // Errors count only where the RAM word is used. The syndrome is that of
  // the first uncorrectable record, or else of the first corrected one.
  always_comb begin
    logic  use_ram;
    logic  found;
    mask_t syndrome_pick;
    use_ram             = (sel_kind != FW_ACC_NONE) && !sel_hit && !sel_forward;
    ecc_single_seen     = use_ram ? fetch.single : '0;
    ecc_double_seen     = use_ram ? fetch.double_error : '0;

    ecc_nxt             = '0;
    ecc_nxt.corrected   = |ecc_single_seen;
    ecc_nxt.uncorrected = |ecc_double_seen;
    ecc_nxt.addr        = ECC_ADDR_W'(sel_addr);
    syndrome_pick       = (ecc_double_seen != '0) ? ecc_double_seen : ecc_single_seen;
    found               = 1'b0;
    for (int k = 0; k < FW_PER_WORD; k++) begin
      if (syndrome_pick[k] && !found) begin
        ecc_nxt.syndrome = ECC_SYNDROME_W'(fetch.syndrome[k]);
        found            = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      exec_valid_r <= 1'b0;
      ecc_r        <= '0;
    end else begin
      exec_valid_r <= (sel_kind != FW_ACC_NONE);
      ecc_r        <= ecc_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    exec_r <= exec_nxt;
  end

  // ===========================================================================
  // Execute, cycle R + 4
  // ===========================================================================
  // Loop of adjacent accesses: wr_r, the choice of reasons by what the access
  // ahead did to this record, the record mux, wr_r.
  word_t           base;
  logic            prior_replaced;
  logic            prior_due;
  fw_rec_reasons_t reasons_keep;
  fw_rec_reasons_t reasons_due;
  fw_rec_reasons_t reasons_prior;
  fw_rec_reasons_t reasons;
  logic            rewrite;

  assign base           = exec_r.forward ? wr_r.word : exec_r.word;
  assign prior_replaced = exec_r.forward && wr_r.replaced[exec_r.slot];
  assign prior_due      = exec_r.forward && wr_r.due_set[exec_r.slot];

  always_comb begin
    reasons_keep  = evaluate(exec_r.keep, i_lat_delta, i_depth_delta, i_refresh);
    reasons_prior = evaluate(exec_r.prior, i_lat_delta, i_depth_delta, i_refresh);
    reasons_due   = reasons_keep;
    if (exec_r.keep.valid && exec_r.keep.sig_equal) begin
      reasons_due.refresh = 1'b1;
    end
    if (prior_replaced) begin
      reasons = reasons_prior;
    end else if (prior_due) begin
      reasons = reasons_due;
    end else begin
      reasons = reasons_keep;
    end
  end

  assign rewrite = (exec_r.kind == FW_ACC_FRAME) && (reasons != '0);

  always_comb begin
    logic aged;
    aged         = 1'b0;
    wr_valid_nxt = exec_valid_r && writes(exec_r.kind);
    wr_nxt       = '{addr: exec_r.addr, word: base, replaced: '0, due_set: '0};
    case (exec_r.kind)
      FW_ACC_FRAME, FW_ACC_WRITE: begin
        if (rewrite || (exec_r.kind == FW_ACC_WRITE)) begin
          wr_nxt.word[exec_r.slot]     = exec_r.replacement;
          wr_nxt.replaced[exec_r.slot] = 1'b1;
        end
      end
      FW_ACC_SCRUB: begin
        for (int k = 0; k < FW_PER_WORD; k++) begin
          aged = (exec_r.forward && wr_r.replaced[k]) ? exec_r.aged_prior : exec_r.aged_keep[k];
          wr_nxt.due_set[k] = base[k].valid && aged;
          wr_nxt.word[k].refresh_due = base[k].refresh_due || wr_nxt.due_set[k];
        end
      end
      default: begin
      end
    endcase
  end

  assign o_reasons    = (exec_valid_r && exec_r.kind == FW_ACC_FRAME) ? reasons : '0;
  assign o_record     = base[exec_r.slot];
  assign o_ecc_single = exec_valid_r && (exec_r.kind != FW_ACC_WRITE) && exec_r.ecc_single;
  assign o_ecc_double = exec_valid_r && (exec_r.kind != FW_ACC_WRITE) && exec_r.ecc_double;
  assign o_ecc        = ecc_r;

  // ===========================================================================
  // Write port
  // ===========================================================================
  logic [CODE_W-1:0] wr_code;

  for (genvar k = 0; k < FW_PER_WORD; k++) begin : g_enc
    mi_secded_enc #(
        .DATA_W(REC_W)
    ) u_enc (
        .i_data(wr_nxt.word[k]),
        .o_code(wr_code[k*REC_CODE_W+:REC_CODE_W])
    );
  end

  mi_sweep_write #(
      .WORDS(WORDS),
      .WIDTH(CODE_W)
  ) u_sweep (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_wr_valid    (wr_valid_nxt),
      .i_wr_addr     (wr_nxt.addr),
      .i_wr_data     (wr_code),
      .i_sweep_active(i_sweep_active),
      .i_sweep_addr  (i_sweep_addr),
      .o_wr_en       (ram_wr_en),
      .o_wr_addr     (ram_wr_addr),
      .o_wr_data     (ram_wr_code)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================
  a_quiet_in_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_sweep_active || (i_kind == FW_ACC_NONE))
  else $error("mi_fw_rec: access during the reset sweep");

  a_forward_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(exec_valid_r && exec_r.forward) || (wr_valid_r && (wr_r.addr == exec_r.addr)))
  else $error("mi_fw_rec: forward from a write that is not there");

  a_one_replaced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !wr_valid_r || ((wr_r.replaced & (wr_r.replaced - 1'b1)) == '0))
  else $error("mi_fw_rec: one access replaced two records");

  a_replace_or_age :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !wr_valid_r || (wr_r.replaced == '0) || (wr_r.due_set == '0))
  else $error("mi_fw_rec: one access both replaced and aged records");

endmodule
