// =============================================================================
// mi_csr_counters.sv : frame and per-stage lookup event counters
// =============================================================================

module mi_csr_counters
  import mi_pkg::*;
  import mi_csr_pkg::*;
(
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  rb_req_t                        i_rb_req,
    output rb_rsp_t                        o_rb_rsp,
    input  frame_events_t                  i_events,
    input  logic          [NUM_STAGES-1:0] i_em_hit,
    input  logic          [NUM_STAGES-1:0] i_em_miss,
    input  logic          [NUM_STAGES-1:0] i_tcm_hit,
    input  logic          [NUM_STAGES-1:0] i_tcm_miss,
    input  logic                           i_clear
);

  localparam int SEL_W = $clog2(NUM_COUNTERS);

  // ===========================================================================
  // Event vector in register order
  // ===========================================================================
  logic [NUM_COUNTERS-1:0] increment;

  always_comb begin
    increment[0]  = i_events.rx_frame;
    increment[1]  = i_events.rx_sb_err;
    increment[2]  = i_events.rx_runt;
    increment[3]  = i_events.rx_giant;
    increment[4]  = i_events.rx_bad_keep;
    increment[5]  = i_events.rx_sof_abort;
    increment[6]  = i_events.rx_discard;
    increment[7]  = i_events.truncated;
    increment[8]  = i_events.parse_err;
    increment[9]  = i_events.inserted;
    increment[10] = i_events.hop_exceeded;
    increment[11] = i_events.mtu_exceeded;
    increment[12] = i_events.tel_mismatch;
    increment[13] = i_events.tx_frame;
    increment[14] = i_events.rpt_sent;
    increment[15] = i_events.rpt_drop_token;
    increment[16] = i_events.rpt_drop_full;
    increment[17] = i_events.rpt_drop_off;
    increment[18] = i_events.sink_strip;
    increment[19] = i_events.sink_err;
    for (int s = 0; s < NUM_STAGES; s++) begin
      increment[NUM_EVENTS+STAGE_COUNTERS*s+STAGE_EM_HIT]   = i_em_hit[s];
      increment[NUM_EVENTS+STAGE_COUNTERS*s+STAGE_EM_MISS]  = i_em_miss[s];
      increment[NUM_EVENTS+STAGE_COUNTERS*s+STAGE_TCM_HIT]  = i_tcm_hit[s];
      increment[NUM_EVENTS+STAGE_COUNTERS*s+STAGE_TCM_MISS] = i_tcm_miss[s];
    end
  end

  // ===========================================================================
  // Counters
  // ===========================================================================
  logic [NUM_COUNTERS-1:0][COUNTER_W-1:0] count_r;

  // A clear wins over an event in the same cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else if (i_clear) begin
      count_r <= '0;
    end else begin
      for (int i = 0; i < NUM_COUNTERS; i++) begin
        if (increment[i]) begin
          count_r[i] <= count_r[i] + 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Register access
  // ===========================================================================
  logic    [BLOCK_OFFSET_W-1:WORD_LSB] offset;
  logic    [      COUNTER_GROUP_W-1:0] block;
  logic    [      COUNTER_GROUP_W-1:0] stage_block;
  logic                                frame_sel;
  logic                                stage_sel;
  logic    [                SEL_W-1:0] sel;
  rb_rsp_t                             rsp_nxt;
  rb_rsp_t                             rsp_r;

  always_comb begin
    offset = i_rb_req.addr[BLOCK_OFFSET_W-1:WORD_LSB];
    block = offset[BLOCK_OFFSET_W-1:COUNTER_GROUP_LSB];
    stage_block = block - STAGE_COUNTER_BLOCK;
    frame_sel   = (offset[BLOCK_OFFSET_W-1:FRAME_AREA_W] == '0)
        && (32'(offset[FRAME_AREA_W-1:WORD_LSB]) < 32'(NUM_EVENTS));
    stage_sel = (block >= STAGE_COUNTER_BLOCK) && (32'(stage_block) < 32'(NUM_STAGES));
    if (frame_sel) begin
      sel = SEL_W'(offset[FRAME_AREA_W-1:WORD_LSB]);
    end else begin
      sel = SEL_W'(NUM_EVENTS + STAGE_COUNTERS * int'(stage_block)
          + int'(offset[COUNTER_GROUP_LSB-1:WORD_LSB]));
    end

    rsp_nxt = '0;
    if (i_rb_req.valid && (i_rb_req.addr[RB_ADDR_W-1:BLOCK_OFFSET_W] == PAGE_COUNTERS)
        && (frame_sel || stage_sel)) begin
      rsp_nxt.ack = 1'b1;
      if (!i_rb_req.write) begin
        rsp_nxt.rdata = count_r[sel];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_r <= '0;
    end else begin
      rsp_r <= rsp_nxt;
    end
  end

  assign o_rb_rsp = rsp_r;

  // Counters are read-only, so write data is never used
  // verilator lint_off UNUSEDSIGNAL
  logic unused_wdata;
  assign unused_wdata = ^i_rb_req.wdata;
  // verilator lint_on UNUSEDSIGNAL

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_select_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rsp_nxt.ack |-> int'(sel) < NUM_COUNTERS)
  else $error("mi_csr_counters: counter select %0d out of range", sel);

  a_counter_steps :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && !$past(
      i_clear
  ) |-> count_r[0] - $past(
      count_r[0]
  ) == COUNTER_W'($past(
      increment[0]
  )))
  else $error("mi_csr_counters: counter 0 did not follow its event");
`endif

endmodule
