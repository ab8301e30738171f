// =============================================================================
// mi_fw_rec_fv.sv : flow record forwarding proof harness
// =============================================================================

module mi_fw_rec_fv
  import mi_pkg::*;
  import mi_fw_pkg::*;
#(
    parameter  int RECORDS  = 8,
    parameter  int SIG_W    = 2,
    parameter  int BUCKET_W = 2,
    parameter  int STAMP_W  = 3,
    localparam int IDX_W    = $clog2(RECORDS),
    localparam int REC_W    = 2 + SIG_W + 2 * BUCKET_W + STAMP_W
) (
    input logic                      i_clk,
    input logic                      i_rst_n,
    input fw_access_e                i_kind,
    input logic       [   IDX_W-1:0] i_index,
    input logic       [   SIG_W-1:0] i_signature,
    input logic       [BUCKET_W-1:0] i_lat_bucket,
    input logic       [BUCKET_W-1:0] i_depth_bucket,
    input logic       [ STAMP_W-1:0] i_stamp,
    input logic       [   REC_W-1:0] i_wdata,
    input logic       [BUCKET_W-1:0] i_lat_delta,
    input logic       [BUCKET_W-1:0] i_depth_delta,
    input logic       [ STAMP_W-1:0] i_refresh
);

  // The tools start from any register value, so the first cycle is a reset.
  // Every reset is followed by the sweep, as in the block, after which every
  // reference record is zero. The reference holds one register per record
  // and applies each access whole, in arrival order, in its execute cycle.
  localparam int WORDS = RECORDS / FW_PER_WORD;
  localparam int SWEEP_W = $clog2(WORDS + 1);
  localparam int EXEC = 4;
  localparam logic [STAMP_W-1:0] OLD_AGE = STAMP_W'(1) << (STAMP_W - 1);

  typedef struct packed {
    logic                valid;
    logic                refresh_due;
    logic [SIG_W-1:0]    signature;
    logic [BUCKET_W-1:0] lat_bucket;
    logic [BUCKET_W-1:0] depth_bucket;
    logic [STAMP_W-1:0]  stamp;
  } record_t;

  fw_rec_reasons_t        out_reasons;
  record_t                out_record;
  logic                   out_single;
  logic                   out_double;
  logic                   sweep_active;
  logic            [13:0] sweep_addr;
  ecc_event_t             ecc;

  mi_fw_rec #(
      .RECORDS (RECORDS),
      .SIG_W   (SIG_W),
      .BUCKET_W(BUCKET_W),
      .STAMP_W (STAMP_W)
  ) u_dut (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_kind        (i_kind),
      .i_index       (i_index),
      .i_signature   (i_signature),
      .i_lat_bucket  (i_lat_bucket),
      .i_depth_bucket(i_depth_bucket),
      .i_stamp       (i_stamp),
      .i_wdata       (i_wdata),
      .i_lat_delta   (i_lat_delta),
      .i_depth_delta (i_depth_delta),
      .i_refresh     (i_refresh),
      .o_reasons     (out_reasons),
      .o_record      (out_record),
      .o_ecc_single  (out_single),
      .o_ecc_double  (out_double),
      .i_sweep_active(sweep_active),
      .i_sweep_addr  (sweep_addr),
      .o_ecc         (ecc)
  );

  // ===========================================================================
  // Reset and sweep
  // ===========================================================================
  logic               reset_seen_r = 1'b0;
  logic [SWEEP_W-1:0] sweep_count_r;
  logic               ready_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reset_seen_r  <= 1'b1;
      sweep_count_r <= '0;
      ready_r       <= 1'b0;
    end else if (!ready_r) begin
      sweep_count_r <= sweep_count_r + 1'b1;
      ready_r       <= (32'(sweep_count_r) == WORDS - 1);
    end
  end

  assign sweep_active = i_rst_n && !ready_r;
  assign sweep_addr   = 14'(sweep_count_r);

  // ===========================================================================
  // Accesses in flight
  // ===========================================================================
  fw_access_e [      EXEC:1]            kind_r;
  logic       [      EXEC:1][IDX_W-1:0] index_r;
  record_t                              wdata_r;
  logic       [   SIG_W-1:0]            signature_r;
  logic       [BUCKET_W-1:0]            lat_bucket_r;
  logic       [BUCKET_W-1:0]            depth_bucket_r;
  logic       [ STAMP_W-1:0]            stamp_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      kind_r <= {EXEC{FW_ACC_NONE}};
    end else begin
      kind_r[1] <= i_kind;
      for (int s = 2; s <= EXEC; s++) begin
        kind_r[s] <= kind_r[s-1];
      end
    end
    index_r[1] <= i_index;
    for (int s = 2; s <= EXEC; s++) begin
      index_r[s] <= index_r[s-1];
    end
    wdata_r        <= i_wdata;
    signature_r    <= i_signature;
    lat_bucket_r   <= i_lat_bucket;
    depth_bucket_r <= i_depth_bucket;
    stamp_r        <= i_stamp;
  end

  // ===========================================================================
  // Serial reference
  // ===========================================================================
  function automatic logic differs_by(input logic [BUCKET_W-1:0] now,
                                      input logic [BUCKET_W-1:0] stored,
                                      input logic [BUCKET_W-1:0] delta);
    logic [BUCKET_W:0] gap;
    gap = (now > stored) ? {1'b0, now} - {1'b0, stored} : {1'b0, stored} - {1'b0, now};
    return (delta != '0) && (gap >= {1'b0, delta});
  endfunction

  record_t         [      RECORDS-1:0] ref_r;
  fw_access_e                          exec_kind;
  logic            [        IDX_W-1:0] exec_index;
  logic            [IDX_W-1:FW_SLOT_W] exec_word;
  record_t                             ref_old;
  record_t                             ref_new;
  fw_rec_reasons_t                     ref_reasons;
  logic                                checked;

  assign exec_kind  = kind_r[EXEC];
  assign exec_index = index_r[EXEC];
  assign exec_word  = exec_index[IDX_W-1:FW_SLOT_W];
  assign ref_old    = ref_r[exec_index];
  assign checked    = ready_r && (exec_kind != FW_ACC_NONE);

  always_comb begin
    ref_reasons = '0;
    if (exec_kind == FW_ACC_FRAME) begin
      if (!ref_old.valid) begin
        ref_reasons.new_flow = 1'b1;
      end else if (ref_old.signature != signature_r) begin
        ref_reasons.evict = 1'b1;
      end else begin
        ref_reasons.latency = differs_by(lat_bucket_r, ref_old.lat_bucket, i_lat_delta);
        ref_reasons.depth = differs_by(depth_bucket_r, ref_old.depth_bucket, i_depth_delta);
        ref_reasons.refresh = ref_old.refresh_due ||
            ((i_refresh != '0) && (STAMP_W'(stamp_r - ref_old.stamp) >= i_refresh));
      end
    end
  end

  always_comb begin
    ref_new              = '0;
    ref_new.valid        = 1'b1;
    ref_new.signature    = signature_r;
    ref_new.lat_bucket   = lat_bucket_r;
    ref_new.depth_bucket = depth_bucket_r;
    ref_new.stamp        = stamp_r;
  end

  always_ff @(posedge i_clk) begin
    if (!ready_r) begin
      ref_r <= '0;
    end else begin
      case (exec_kind)
        FW_ACC_FRAME: begin
          if (ref_reasons != '0) begin
            ref_r[exec_index] <= ref_new;
          end
        end
        FW_ACC_WRITE: begin
          ref_r[exec_index] <= wdata_r;
        end
        FW_ACC_SCRUB: begin
          for (int r = 0; r < RECORDS; r++) begin
            if ((r / FW_PER_WORD == 32'(exec_word)) && ref_r[r].valid &&
                (STAMP_W'(stamp_r - ref_r[r].stamp) >= OLD_AGE)) begin
              ref_r[r].refresh_due <= 1'b1;
            end
          end
        end
        default: begin
        end
      endcase
    end
  end

  // ===========================================================================
  // Induction invariants
  // ===========================================================================
  // These look inside the unit so the proof closes. The word on the write
  // port equals the reference, and so does every word of the array that
  // the port is not writing, once coded.
  localparam int REC_CODE_W = mi_secded_pkg::secded_code_width(REC_W);

  logic [WORDS-1:0][FW_PER_WORD-1:0][REC_CODE_W-1:0] ref_code;
  logic [WORDS-1:0][FW_PER_WORD-1:0][REC_CODE_W-1:0] array_view;
  logic [WORDS-1:0]                                  port_word;
  logic [WORDS-1:0]                                  port_newest;
  logic [WORDS-1:0]                                  array_newest;

  // The RAM registers its ports, so the array is seen with its staged write
  // applied, which holds wr_r or, after the sweep, the last sweep word
  always_comb begin
    for (int w = 0; w < WORDS; w++) begin
      array_view[w] = u_dut.u_ram.g_flop.mem[w];
    end
    if (u_dut.u_ram.g_flop.wr_en) begin
      array_view[u_dut.u_ram.g_flop.wr_addr] = u_dut.u_ram.g_flop.wr_data;
    end
  end

  for (genvar w = 0; w < WORDS; w++) begin : g_word
    for (genvar k = 0; k < FW_PER_WORD; k++) begin : g_record
      mi_secded_enc #(
          .DATA_W(REC_W)
      ) u_enc (
          .i_data(ref_r[w*FW_PER_WORD+k]),
          .o_code(ref_code[w][k])
      );
    end
    assign port_word[w] = u_dut.wr_valid_r && (32'(u_dut.wr_r.addr) == w);
    assign port_newest[w] = !port_word[w] || (u_dut.wr_r.word == ref_r[w*FW_PER_WORD+:FW_PER_WORD]);
    assign array_newest[w] = port_word[w] || (array_view[w] == ref_code[w]);
  end

  p_port_newest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !ready_r || (&port_newest))
  else $error("mi_fw_rec_fv: write port holds a stale word");

  p_array_newest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !ready_r || (&array_newest))
  else $error("mi_fw_rec_fv: array holds a stale word");

  // ===========================================================================
  // Environment
  // ===========================================================================
  e_reset_first :
  assume property (@(posedge i_clk) reset_seen_r || !i_rst_n);

  e_quiet_in_sweep :
  assume property (@(posedge i_clk) !sweep_active || (i_kind == FW_ACC_NONE));

  e_known_kind :
  assume property (@(posedge i_clk) 32'(i_kind) <= 32'(FW_ACC_SCRUB));

  // ===========================================================================
  // Properties
  // ===========================================================================
  p_record_serial :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !checked || out_record == ref_old)
  else
    $error(
        "mi_fw_rec_fv: record %0d read as %h, serial order gives %h",
        exec_index,
        out_record,
        ref_old
    );

  p_reasons_serial :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !checked || out_reasons == ref_reasons)
  else
    $error(
        "mi_fw_rec_fv: record %0d reasons %b, serial order gives %b",
        exec_index,
        out_reasons,
        ref_reasons
    );

  p_no_reasons_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) checked || out_reasons == '0)
  else $error("mi_fw_rec_fv: reasons without an access");

  p_no_false_error :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !ready_r || (!out_single && !out_double && !ecc.corrected && !ecc.uncorrected))
  else $error("mi_fw_rec_fv: error reported on a clean array");

endmodule
