// =============================================================================
// mi_fw.sv : flow watch unit
// =============================================================================

module mi_fw
  import mi_pkg::*;
  import mi_fw_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic       [      TIME_W-1:0] i_time_ns,
    // Only the hashed containers, the frame flags, the sideband and the
    // maintenance fields are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  hp_slot_t                      i_slot,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                          i_fw_enable,
    input  logic                          i_sink,
    output logic                          o_report,
    output logic       [       RSN_W-1:0] o_reasons,
    output logic       [      COLL_W-1:0] o_collector,
    output maint_t                        o_maint,
    input  rb_req_t                       i_rb_req,
    output rb_rsp_t                       o_rb_rsp,
    input  logic                          i_sweep_active,
    input  logic       [SWEEP_ADDR_W-1:0] i_sweep_addr,
    output ecc_event_t                    o_ecc
);

  localparam int LAT_W = 32;
  localparam int BUCKET_MAX = (1 << FW_BUCKET_W) - 1;
  localparam int HYST_DELAY = FW_CYC_EXEC - FW_CYC_DECODE - 1;

  typedef logic [FW_TABLE_WORDS-1:0][31:0] table_data_t;

  // Accesses of each table
  typedef struct packed {
    fw_access_e record;
    fw_access_e hyst;
  } access_t;

  // Slot fields carried along the pipeline
  typedef struct packed {
    logic [COLL_W-1:0]      collector;
    logic [QID_W-1:0]       qid;
    logic [DEPTH_W-1:0]     deq_depth;
    maint_op_e              op;
    table_e                 table_id;
    logic [2:0]             stage;
    logic [MAINT_IDX_W-1:0] index;
    table_data_t            data;
  } carry_t;

  // ===========================================================================
  // Registers
  // ===========================================================================
  logic       [FW_HASH_CONT-1:0]                 hash_valid;
  logic       [FW_HASH_CONT-1:0][CONT_IDX_W-1:0] hash_cont;
  fw_config_t                                    fw_config;

  mi_fw_regs u_regs (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_rb_req    (i_rb_req),
      .o_rb_rsp    (o_rb_rsp),
      .o_hash_valid(hash_valid),
      .o_hash_cont (hash_cont),
      .o_config    (fw_config)
  );

  // ===========================================================================
  // Input classification
  // ===========================================================================
  logic    frame_in;
  logic    watched_in;
  logic    maint_in;
  access_t access_in;
  carry_t  carry_in;

  assign frame_in = (i_slot.kind == SLOT_FRAME);
  assign watched_in = frame_in && (i_slot.meta.rx == '0) && !i_slot.meta.prs.truncated &&
      !i_slot.meta.prs.parse_err && i_fw_enable && i_slot.ctrl.fw_enable;
  assign maint_in = (i_slot.kind == SLOT_MAINT);

  always_comb begin
    access_in.record = FW_ACC_NONE;
    access_in.hyst   = FW_ACC_NONE;
    if (watched_in) begin
      access_in.record = FW_ACC_FRAME;
      access_in.hyst   = FW_ACC_FRAME;
    end else if (maint_in && (i_slot.body.maint.req.table_id == TBL_FW_REC)) begin
      case (i_slot.body.maint.req.op)
        MOP_READ:  access_in.record = FW_ACC_READ;
        MOP_WRITE: access_in.record = FW_ACC_WRITE;
        MOP_SCRUB: access_in.record = FW_ACC_SCRUB;
        default:   access_in.record = FW_ACC_NONE;
      endcase
    end else if (maint_in && (i_slot.body.maint.req.table_id == TBL_FW_QUEUE)) begin
      case (i_slot.body.maint.req.op)
        MOP_READ:  access_in.hyst = FW_ACC_READ;
        MOP_WRITE: access_in.hyst = FW_ACC_WRITE;
        default:   access_in.hyst = FW_ACC_NONE;
      endcase
    end
  end

  always_comb begin
    carry_in.collector = i_slot.ctrl.collector;
    carry_in.qid       = i_slot.meta.sb.qid;
    carry_in.deq_depth = i_slot.meta.sb.deq_depth;
    carry_in.op        = i_slot.body.maint.req.op;
    carry_in.table_id  = i_slot.body.maint.req.table_id;
    carry_in.stage     = i_slot.body.maint.req.stage;
    carry_in.index     = i_slot.body.maint.req.index;
    carry_in.data      = i_slot.body.maint.req.data[FW_TABLE_WORDS*32-1:0];
  end

  // ===========================================================================
  // Pipeline of slot fields
  // ===========================================================================
  // access_r[n] and carry_r[n] hold the slot n + 1 cycles after it was on
  // i_slot. Only the accesses are reset.
  access_t [FW_CYC_EXEC-1:0] access_r;
  carry_t  [FW_CYC_EXEC-1:0] carry_r;
  logic    [     TIME_W-1:0] time_r;
  logic    [       TS_W-1:0] ig_ts_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < FW_CYC_EXEC; s++) begin
        access_r[s].record <= FW_ACC_NONE;
        access_r[s].hyst   <= FW_ACC_NONE;
      end
    end else begin
      access_r[0] <= access_in;
      for (int s = 1; s < FW_CYC_EXEC; s++) begin
        access_r[s] <= access_r[s-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    carry_r[0] <= carry_in;
    for (int s = 1; s < FW_CYC_EXEC; s++) begin
      carry_r[s] <= carry_r[s-1];
    end
  end

  // The time sample is taken at the edge that captures the slot
  always_ff @(posedge i_clk) begin
    time_r  <= i_time_ns;
    ig_ts_r <= i_slot.meta.sb.ig_ts;
  end

  // ===========================================================================
  // Hash, cycle 0
  // ===========================================================================
  // The record index is registered before the RAM, so the hash and the
  // group select of the tiles fall in different cycles. The index is the
  // hash of a watched frame or the index of a table command.
  logic [FW_CRC_W-1:0] crc;
  logic [FW_IDX_W-1:0] record_index;
  logic [FW_IDX_W-1:0] record_index_r;
  logic [FW_SIG_W-1:0] signature_crc_r;

  mi_fw_hash u_hash (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_hv        (i_slot.body.hv[NUM_CONT-1:0]),
      .i_hash_valid(hash_valid),
      .i_hash_cont (hash_cont),
      .o_crc       (crc)
  );

  assign record_index = watched_in ? crc[FW_IDX_W-1:0] : carry_in.index[FW_IDX_W-1:0];

  always_ff @(posedge i_clk) begin
    record_index_r  <= record_index;
    signature_crc_r <= crc[FW_CRC_W-1:FW_CRC_W-FW_SIG_W];
  end

  // ===========================================================================
  // Latency and time, cycle 1
  // ===========================================================================
  logic [      LAT_W-1:0] latency;
  logic [FW_THRESH_W-1:0] latency_wide;
  logic [     TIME_W-1:0] time_units;
  logic [   FW_SIG_W-1:0] signature_r;
  logic [      LAT_W-1:0] latency_r;
  logic [FW_THRESH_W-1:0] latency_wide_r;
  logic [ FW_STAMP_W-1:0] stamp_r;

  mi_hop_latency u_latency (
      .i_egress_time (time_r[TS_W-1:0]),
      .i_ig_ts       (ig_ts_r),
      .o_latency     (latency),
      .o_latency_wide(latency_wide)
  );

  assign time_units = time_r >> fw_config.time_shift;

  always_ff @(posedge i_clk) begin
    signature_r    <= signature_crc_r;
    latency_r      <= latency;
    latency_wide_r <= latency_wide;
    stamp_r        <= time_units[FW_STAMP_W-1:0];
  end

  // ===========================================================================
  // Wait for the record read, cycle 2
  // ===========================================================================
  logic [   FW_SIG_W-1:0] signature_wait_r;
  logic [      LAT_W-1:0] latency_wait_r;
  logic [FW_THRESH_W-1:0] latency_wide_wait_r;
  logic [ FW_STAMP_W-1:0] stamp_wait_r;

  always_ff @(posedge i_clk) begin
    signature_wait_r    <= signature_r;
    latency_wait_r      <= latency_r;
    latency_wide_wait_r <= latency_wide_r;
    stamp_wait_r        <= stamp_r;
  end

  // ===========================================================================
  // Buckets and hysteresis, cycle 3
  // ===========================================================================
  access_t                    access_decode;
  carry_t                     at_decode;
  logic     [      LAT_W-1:0] lat_shifted;
  logic     [    DEPTH_W-1:0] depth_shifted;
  logic     [FW_BUCKET_W-1:0] lat_bucket_r;
  logic     [FW_BUCKET_W-1:0] depth_bucket_r;
  logic     [   FW_SIG_W-1:0] signature_sel_r;
  logic     [ FW_STAMP_W-1:0] stamp_sel_r;
  logic                       hyst_up;
  logic                       hyst_down;
  fw_hyst_t                   hyst_entry;

  assign access_decode = access_r[FW_CYC_DECODE-1];
  assign at_decode     = carry_r[FW_CYC_DECODE-1];
  assign lat_shifted   = latency_wait_r >> fw_config.lat_shift;
  assign depth_shifted = at_decode.deq_depth >> fw_config.depth_shift;

  always_ff @(posedge i_clk) begin
    lat_bucket_r    <= (lat_shifted > LAT_W'(BUCKET_MAX)) ? FW_BUCKET_W'(BUCKET_MAX) :
        lat_shifted[FW_BUCKET_W-1:0];
    depth_bucket_r  <= (depth_shifted > DEPTH_W'(BUCKET_MAX)) ? FW_BUCKET_W'(BUCKET_MAX) :
        depth_shifted[FW_BUCKET_W-1:0];
    signature_sel_r <= signature_wait_r;
    stamp_sel_r <= stamp_wait_r;
  end

  mi_fw_hyst u_hyst (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_kind   (access_decode.hyst),
      .i_queue  ((access_decode.hyst == FW_ACC_FRAME) ? at_decode.qid : at_decode.index[QID_W-1:0]),
      .i_latency(latency_wide_wait_r),
      .i_depth  (at_decode.deq_depth),
      .i_wdata  (at_decode.data),
      .o_up     (hyst_up),
      .o_down   (hyst_down),
      .o_entry  (hyst_entry)
  );

  // ===========================================================================
  // Records, cycles 1 to 5
  // ===========================================================================
  carry_t          at_select;
  fw_rec_reasons_t rec_reasons;
  fw_record_t      rec_read;
  logic            rec_ecc_single;
  logic            rec_ecc_double;

  assign at_select = carry_r[FW_CYC_SELECT-1];

  mi_fw_rec u_rec (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_kind        (access_r[FW_CYC_ACCESS-1].record),
      .i_index       (record_index_r),
      .i_signature   (signature_sel_r),
      .i_lat_bucket  (lat_bucket_r),
      .i_depth_bucket(depth_bucket_r),
      .i_stamp       (stamp_sel_r),
      .i_wdata       ({at_select.data[FWR_WORD_HI], at_select.data[FWR_WORD_LO]}),
      .i_lat_delta   (fw_config.lat_delta),
      .i_depth_delta (fw_config.depth_delta),
      .i_refresh     (fw_config.refresh),
      .o_reasons     (rec_reasons),
      .o_record      (rec_read),
      .o_ecc_single  (rec_ecc_single),
      .o_ecc_double  (rec_ecc_double),
      .i_sweep_active(i_sweep_active),
      .i_sweep_addr  (i_sweep_addr),
      .o_ecc         (o_ecc)
  );

  // Hysteresis results wait for the record result
  logic     [HYST_DELAY-1:0] hyst_up_r;
  logic     [HYST_DELAY-1:0] hyst_down_r;
  fw_hyst_t [HYST_DELAY-1:0] hyst_entry_r;

  always_ff @(posedge i_clk) begin
    hyst_up_r[0]    <= hyst_up;
    hyst_down_r[0]  <= hyst_down;
    hyst_entry_r[0] <= hyst_entry;
    for (int s = 1; s < HYST_DELAY; s++) begin
      hyst_up_r[s]    <= hyst_up_r[s-1];
      hyst_down_r[s]  <= hyst_down_r[s-1];
      hyst_entry_r[s] <= hyst_entry_r[s-1];
    end
  end

  // ===========================================================================
  // Result, cycle 5 to the output register
  // ===========================================================================
  access_t              access_exec;
  carry_t               at_exec;
  logic                 hyst_up_exec;
  logic                 hyst_down_exec;
  fw_hyst_t             hyst_exec;
  logic     [RSN_W-1:0] reasons;
  maint_t               maint_nxt;

  assign access_exec    = access_r[FW_CYC_EXEC-1];
  assign at_exec        = carry_r[FW_CYC_EXEC-1];
  assign hyst_up_exec   = hyst_up_r[HYST_DELAY-1];
  assign hyst_down_exec = hyst_down_r[HYST_DELAY-1];
  assign hyst_exec      = hyst_entry_r[HYST_DELAY-1];

  always_comb begin
    reasons                   = '0;
    reasons[RSN_LAT_BUCKET]   = rec_reasons.latency;
    reasons[RSN_DEPTH_BUCKET] = rec_reasons.depth;
    reasons[RSN_NEW_FLOW]     = rec_reasons.new_flow;
    reasons[RSN_EVICT]        = rec_reasons.evict;
    reasons[RSN_REFRESH]      = rec_reasons.refresh;
    reasons[RSN_HYST_UP]      = hyst_up_exec;
    reasons[RSN_HYST_DOWN]    = hyst_down_exec;
  end

  // The sink export of mi_tmd joins the flow watch reasons of its frame
  logic             frame_report;
  logic [RSN_W-1:0] frame_reasons;

  always_comb begin
    frame_reasons           = (access_exec.record == FW_ACC_FRAME) ? reasons : '0;
    frame_reasons[RSN_SINK] = i_sink;
    frame_report            = (frame_reasons != '0);
  end

  // Words past the table's own read as zero
  always_comb begin
    maint_nxt                             = '0;
    maint_nxt.op                          = at_exec.op;
    maint_nxt.table_id                    = at_exec.table_id;
    maint_nxt.stage                       = at_exec.stage;
    maint_nxt.index                       = at_exec.index;
    maint_nxt.data[FW_TABLE_WORDS*32-1:0] = at_exec.data;
    case (access_exec.record)
      FW_ACC_READ: begin
        maint_nxt.done                     = 1'b1;
        maint_nxt.data                     = '0;
        maint_nxt.data[FWR_WORD_LO*32+:32] = rec_read[31:0];
        maint_nxt.data[FWR_WORD_HI*32+:32] = rec_read[63:32];
        maint_nxt.ecc_single               = rec_ecc_single;
        maint_nxt.ecc_double               = rec_ecc_double;
      end
      FW_ACC_WRITE: begin
        maint_nxt.done = 1'b1;
      end
      FW_ACC_SCRUB: begin
        maint_nxt.done       = 1'b1;
        maint_nxt.ecc_single = rec_ecc_single;
        maint_nxt.ecc_double = rec_ecc_double;
      end
      default: begin
      end
    endcase
    case (access_exec.hyst)
      FW_ACC_READ: begin
        maint_nxt.done = 1'b1;
        maint_nxt.data = '0;
        maint_nxt.data[FWQ_WORD_HIGH*32+:32] = hyst_exec.high[31:0];
        maint_nxt.data[FWQ_WORD_LOW*32+:32] = hyst_exec.low[31:0];
        maint_nxt.data[FWQ_WORD_CTRL*32+FWQ_HIGH32] = hyst_exec.high[32];
        maint_nxt.data[FWQ_WORD_CTRL*32+FWQ_LOW32] = hyst_exec.low[32];
        maint_nxt.data[FWQ_WORD_CTRL*32+FWQ_DEPTH] = hyst_exec.depth_metric;
        maint_nxt.data[FWQ_WORD_CTRL*32+FWQ_ENABLE] = hyst_exec.enable;
        maint_nxt.data[FWQ_WORD_CTRL*32+FWQ_STATE] = hyst_exec.state;
      end
      FW_ACC_WRITE: begin
        maint_nxt.done = 1'b1;
      end
      default: begin
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_report    <= 1'b0;
      o_reasons   <= '0;
      o_collector <= '0;
      o_maint     <= '0;
    end else begin
      o_report    <= frame_report;
      o_reasons   <= frame_reasons;
      o_collector <= at_exec.collector;
      o_maint     <= maint_nxt;
    end
  end

  // Slot fields that each stage leaves to another
  logic unused_fields;
  assign unused_fields = ^{time_units, crc, access_decode, at_decode, at_select, at_exec};

  // ===========================================================================
  // Assertions
  // ===========================================================================
  a_report_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_report && !o_reasons[RSN_SINK] |->
      $past(
      watched_in, FW_CYC_OUT
  ))
  else $error("mi_fw: report without a watched frame %0d cycles earlier", FW_CYC_OUT);

  a_sink_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sink |-> $past(
      frame_in, FW_CYC_OUT - 1
  ))
  else $error("mi_fw: sink export without a frame %0d cycles earlier", FW_CYC_OUT - 1);

  a_done_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_maint.done |-> $past(
      maint_in, FW_CYC_OUT
  ))
  else $error("mi_fw: table access done without its slot");

  a_one_table :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (access_in.record == FW_ACC_NONE) || (access_in.hyst == FW_ACC_NONE) || watched_in)
  else $error("mi_fw: slot routed to both tables");

  a_queue_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(maint_in && i_slot.body.maint.req.table_id == TBL_FW_QUEUE) ||
      (32'(i_slot.body.maint.req.index) < NUM_QUEUES))
  else $error("mi_fw: hysteresis index out of range");

endmodule
