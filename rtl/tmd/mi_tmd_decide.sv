// =============================================================================
// mi_tmd_decide.sv : insertion decision and telemetry field edits
// =============================================================================

module mi_tmd_decide
  import mi_pkg::*;
  import mi_tmd_pkg::*;
(
    input  logic                                      i_clk,
    input  logic                                      i_rst_n,
    input  logic                                      i_eligible,
    input  logic                                      i_sink,
    input  logic          [  MD_CNT_W-1:0]            i_words,
    input  logic          [    WORD_W-1:0]            i_shim,
    input  logic          [    WORD_W-1:0]            i_tel0,
    input  logic          [ WIN_OFF_W-1:0]            i_shim_off,
    input  logic          [     LEN_W-1:0]            i_frame_len,
    input  logic                                      i_len_unknown,
    input  logic          [   LPORT_W-1:0]            i_lport,
    input  logic          [NUM_LPORTS-1:0][LEN_W-1:0] i_mtu,
    output tel_decision_t                             o_decision
);

  // The outputs follow the inputs by two cycles.

  localparam int SUM_W = LEN_W + 1;
  localparam int WORD_BYTES_W = $clog2(WORD_W / 8);

  typedef enum logic [2:0] {
    DEC_NONE     = 3'd0,
    DEC_MISMATCH = 3'd1,
    DEC_HOP      = 3'd2,
    DEC_MTU      = 3'd3,
    DEC_INSERT   = 3'd4,
    DEC_SINK     = 3'd5,
    DEC_SINK_ERR = 3'd6
  } decision_e;

  // Shortest block a sink strips: the shim and the telemetry header
  localparam int SINK_MIN_WORDS = (SHIM_BYTES + TEL_BYTES) / (WORD_W / 8);

  // ===========================================================================
  // Checks
  // ===========================================================================
  logic      [  HOP_ML_W-1:0] hop_ml;
  logic      [     RHC_W-1:0] rhc;
  logic      [  SHIM_LEN_W:0] shim_len_sum;
  logic      [     SUM_W-1:0] grown_len;
  logic                       over_mtu;
  logic                       over_shim;
  logic      [SHIM_LEN_W-1:0] shim_len;
  logic      [     SUM_W-1:0] block_end;
  logic                       sink_ok;
  decision_e                  decision;

  assign hop_ml       = i_tel0[HOP_ML_LSB+:HOP_ML_W];
  assign rhc          = i_tel0[RHC_W-1:0];
  assign shim_len     = i_shim[SHIM_LEN_LSB+:SHIM_LEN_W];
  assign shim_len_sum = {1'b0, shim_len} + (SHIM_LEN_W + 1)'(i_words);
  assign grown_len    = SUM_W'(i_frame_len) + (SUM_W'(i_words) << WORD_BYTES_W);
  assign over_mtu     = i_len_unknown || (grown_len > SUM_W'(i_mtu[i_lport]));
  assign over_shim    = shim_len_sum[SHIM_LEN_W];

  // A sink block must lie within the header-path length
  assign block_end    = SUM_W'(i_shim_off) + (SUM_W'(shim_len) << WORD_BYTES_W);
  assign sink_ok      = (shim_len >= SHIM_LEN_W'(SINK_MIN_WORDS)) && !i_len_unknown;

  always_comb begin
    if (!i_eligible) begin
      decision = DEC_NONE;
    end else if (i_sink) begin
      decision = (sink_ok && (block_end <= SUM_W'(i_frame_len))) ? DEC_SINK : DEC_SINK_ERR;
    end else if (hop_ml != HOP_ML_W'(i_words)) begin
      decision = DEC_MISMATCH;
    end else if (rhc == '0) begin
      decision = DEC_HOP;
    end else if (over_mtu || over_shim) begin
      decision = DEC_MTU;
    end else begin
      decision = DEC_INSERT;
    end
  end

  // ===========================================================================
  // Edits
  // ===========================================================================
  decision_e                  decision_r;
  logic      [  MD_CNT_W-1:0] words_r;
  logic      [    WORD_W-1:0] shim_r;
  logic      [    WORD_W-1:0] tel0_r;
  logic      [SHIM_LEN_W-1:0] shim_len_sum_r;
  logic      [    WORD_W-1:0] shim_new;
  logic      [    WORD_W-1:0] tel0_new;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      decision_r <= DEC_NONE;
    end else begin
      decision_r <= decision;
    end
  end

  always_ff @(posedge i_clk) begin
    words_r        <= i_words;
    shim_r         <= i_shim;
    tel0_r         <= i_tel0;
    shim_len_sum_r <= shim_len_sum[SHIM_LEN_W-1:0];
  end

  always_comb begin
    shim_new = shim_r;
    tel0_new = tel0_r;
    case (decision_r)
      DEC_HOP: tel0_new[TEL_E_BIT] = 1'b1;
      DEC_MTU: tel0_new[TEL_M_BIT] = 1'b1;
      DEC_INSERT: begin
        tel0_new[RHC_W-1:0] = tel0_r[RHC_W-1:0] - 1'b1;
        shim_new[SHIM_LEN_LSB+:SHIM_LEN_W] = shim_len_sum_r;
      end
      default: ;
    endcase
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  tel_decision_t decision_out_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      decision_out_r.insert       <= 1'b0;
      decision_out_r.words        <= '0;
      decision_out_r.tel_edit     <= 1'b0;
      decision_out_r.hop_exceeded <= 1'b0;
      decision_out_r.mtu_exceeded <= 1'b0;
      decision_out_r.tel_mismatch <= 1'b0;
      decision_out_r.sink         <= 1'b0;
      decision_out_r.sink_err     <= 1'b0;
    end else begin
      decision_out_r.insert       <= (decision_r == DEC_INSERT);
      decision_out_r.words        <= (decision_r == DEC_INSERT) ? words_r : '0;
      decision_out_r.tel_edit     <= (decision_r inside {DEC_HOP, DEC_MTU, DEC_INSERT});
      decision_out_r.hop_exceeded <= (decision_r == DEC_HOP);
      decision_out_r.mtu_exceeded <= (decision_r == DEC_MTU);
      decision_out_r.tel_mismatch <= (decision_r == DEC_MISMATCH);
      decision_out_r.sink         <= (decision_r == DEC_SINK);
      decision_out_r.sink_err     <= (decision_r == DEC_SINK_ERR);
    end
  end

  always_ff @(posedge i_clk) begin
    decision_out_r.shim_new <= shim_new;
    decision_out_r.tel0_new <= tel0_new;
  end

  assign o_decision = decision_out_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  a_one_outcome :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {
        o_decision.insert,
        o_decision.hop_exceeded,
        o_decision.mtu_exceeded,
        o_decision.tel_mismatch,
        o_decision.sink,
        o_decision.sink_err
      }
  ))
  else $error("mi_tmd_decide: more than one outcome for a frame");

  a_insert_edit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_decision.insert |-> o_decision.tel_edit && 32'(o_decision.words) <= MD_MAX_WORDS)
  else $error("mi_tmd_decide: insertion without an edit or with too many words");

  a_fields_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_decision.tel_edit && $past(
      i_rst_n
  ) && $past(
      i_rst_n, 2
  ) |-> o_decision.shim_new == $past(
      i_shim, 2
  ) && o_decision.tel0_new == $past(
      i_tel0, 2
  ))
  else $error("mi_tmd_decide: telemetry fields changed without an edit");

  a_decide_eligible :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) decision != DEC_NONE |-> i_eligible)
  else $error("mi_tmd_decide: decision for a frame not processed for telemetry");

  a_sink_checked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      decision == DEC_SINK |-> i_eligible && i_sink && !i_len_unknown &&
      block_end <= SUM_W'(i_frame_len))
  else $error("mi_tmd_decide: sink block passes the header-path length");

  a_unknown_no_insert :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_len_unknown |-> decision != DEC_INSERT)
  else $error("mi_tmd_decide: insertion into a frame of unknown length");

endmodule
