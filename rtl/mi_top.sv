// =============================================================================
// mi_top.sv : Marshal-INT egress telemetry pipeline top level
// =============================================================================

module mi_top
  import mi_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic [    TIME_W-1:0] i_time_ns,
    // Frame in
    input  logic                  i_s_tvalid,
    output logic                  o_s_tready,
    input  logic [    DATA_W-1:0] i_s_tdata,
    input  logic [    KEEP_W-1:0] i_s_tkeep,
    input  logic                  i_s_tlast,
    input  logic                  i_s_sof,
    input  logic [    PORT_W-1:0] i_s_ig_port,
    input  logic [    PORT_W-1:0] i_s_eg_port,
    input  logic [     QID_W-1:0] i_s_qid,
    input  logic [   DEPTH_W-1:0] i_s_enq_depth,
    input  logic [   DEPTH_W-1:0] i_s_deq_depth,
    input  logic [      TS_W-1:0] i_s_ig_ts,
    input  logic                  i_s_err,
    // Frame out
    output logic                  o_m_tvalid,
    input  logic                  i_m_tready,
    output logic [    DATA_W-1:0] o_m_tdata,
    output logic [    KEEP_W-1:0] o_m_tkeep,
    output logic                  o_m_tlast,
    output logic                  o_m_sof,
    output logic [    PORT_W-1:0] o_m_eg_port,
    output logic [     QID_W-1:0] o_m_qid,
    output logic                  o_m_err,
    // Report out
    output logic                  o_r_tvalid,
    input  logic                  i_r_tready,
    output logic [    DATA_W-1:0] o_r_tdata,
    output logic [    KEEP_W-1:0] o_r_tkeep,
    output logic                  o_r_tlast,
    output logic                  o_r_sof,
    output logic [           1:0] o_r_collector,
    // Programming
    input  logic                  i_axil_awvalid,
    output logic                  o_axil_awready,
    input  logic [ RB_ADDR_W-1:0] i_axil_awaddr,
    input  logic [           2:0] i_axil_awprot,
    input  logic                  i_axil_wvalid,
    output logic                  o_axil_wready,
    input  logic [          31:0] i_axil_wdata,
    input  logic [           3:0] i_axil_wstrb,
    output logic                  o_axil_bvalid,
    input  logic                  i_axil_bready,
    output logic [           1:0] o_axil_bresp,
    input  logic                  i_axil_arvalid,
    output logic                  o_axil_arready,
    input  logic [ RB_ADDR_W-1:0] i_axil_araddr,
    input  logic [           2:0] i_axil_arprot,
    output logic                  o_axil_rvalid,
    input  logic                  i_axil_rready,
    output logic [          31:0] o_axil_rdata,
    output logic [           1:0] o_axil_rresp,
    // Interrupt
    output logic                  o_irq
);

  // ===========================================================================
  // Declarations
  // ===========================================================================
  localparam int DL_USED_W = $clog2(DL_BEATS + 1);
  localparam int HRF_USED_W = $clog2(HRF_DEPTH + 1);
  localparam int SIDE_USED_W = $clog2(SIDE_DEPTH + 1);
  localparam int SIDE_LAT = NUM_STAGES * STAGE_LAT + FW_LAT;

  sideband_t                           s_sb;

  logic                                rx_tready;
  rb_req_t                             rb_req;
  rb_req_t                             rb_req_r;
  rb_rsp_t                             rb_rsp;
  rb_rsp_t                             rb_rsp_r;
  rb_rsp_t                             rsp_rx;
  rb_rsp_t                             rsp_prs;
  rb_rsp_t                             rsp_tmd;
  rb_rsp_t                             rsp_fw;
  rb_rsp_t                             rsp_rpt;
  rb_rsp_t        [   NUM_STAGES-1:0]  rsp_stage;

  // The scrub enable is used inside mi_csr only
  /* verilator lint_off UNUSEDSIGNAL */
  global_ctrl_t                        global_ctrl;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                sweep_active;
  logic           [             13:0]  sweep_addr;

  logic                                maint_valid;
  maint_t                              maint_req;
  logic                                maint_long;
  logic                                maint_ready;
  logic                                maint_done;
  logic                                maint_done_r;
  maint_t                              maint_result;
  maint_t                              maint_result_r;
  logic                                switch_pending;
  logic                                active_bank;

  frame_events_t                       events_rx;
  frame_events_t                       events_tmd;
  frame_events_t                       events_dep;
  frame_events_t                       events_rpt;
  frame_events_t                       events_all;

  ecc_event_t     [     NUM_RAMS-1:0]  ecc_events;
  logic           [   NUM_STAGES-1:0]  em_hit;
  logic           [   NUM_STAGES-1:0]  em_miss;
  logic           [   NUM_STAGES-1:0]  tcm_hit;
  logic           [   NUM_STAGES-1:0]  tcm_miss;

  rx_slot_t                            rx_slot;
  hp_slot_t       [   NUM_STAGES:0]    stage_slot;
  hp_side_t                            prs_side;
  // The control word ends its life in mi_fw, beside mi_tmd
  /* verilator lint_off UNUSEDSIGNAL */
  hp_slot_t                            tmd_slot;
  hp_slot_t                            tail_slot_r;
  /* verilator lint_on UNUSEDSIGNAL */
  slot_kind_e                          tail_kind_r;
  tel_result_t                         tmd_tel;
  tel_result_t                         tail_tel_r;
  logic                                fw_report;
  logic           [         RSN_W-1:0] fw_reasons;
  logic           [        COLL_W-1:0] fw_collector;
  maint_t                              fw_maint;
  logic           [             31:0]  node_id;

  logic                                dl_push;
  dl_beat_t                            dl_push_beat;
  logic                                dl_push_ready;
  logic           [    DL_USED_W-1:0]  dl_used;
  logic                                dl_pop_valid;
  logic                                dl_pop_ready;
  dl_beat_t                            dl_pop_beat;

  logic                                side_push;
  logic                                side_push_ready;
  logic           [  SIDE_USED_W-1:0]  side_used;
  logic                                side_valid;
  hp_side_t                            side_head;

  logic                                hrf_push;
  hrf_entry_t                          hrf_push_entry;
  logic                                hrf_push_ready;
  logic           [   HRF_USED_W-1:0]  hrf_used;
  logic                                hrf_pop_valid;
  logic                                hrf_pop_ready;
  hrf_entry_t                          hrf_pop_entry;

  logic                                tx_beat;
  logic           [      LPORT_W-1:0]  tx_lport;
  logic           [      LPORT_W-1:0]  tx_lport_r;
  logic           [              7:0]  tx_bytes;

  logic                                rpt_valid;
  rpt_req_t                            rpt_req;

  // ===========================================================================
  // Configuration
  // ===========================================================================
  // The register bus is registered here, between mi_csr and the units, once
  // each way. The request reaches every unit, so its net is split into two
  // hops, and the OR of the answers gets a cycle of its own before mi_csr.
  // mi_csr expects the answer RB_LAT cycles after its request and delays its
  // own registers to match.
  always_comb begin
    rb_rsp = rsp_rx | rsp_prs | rsp_tmd | rsp_fw | rsp_rpt;
    for (int s = 0; s < NUM_STAGES; s++) begin
      rb_rsp = rb_rsp | rsp_stage[s];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rb_req_r <= '0;
      rb_rsp_r <= '0;
    end else begin
      rb_req_r <= rb_req;
      rb_rsp_r <= rb_rsp;
    end
  end

  assign events_all = events_rx | events_tmd | events_dep | events_rpt;

  mi_csr u_csr (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_axil_awvalid  (i_axil_awvalid),
      .o_axil_awready  (o_axil_awready),
      .i_axil_awaddr   (i_axil_awaddr),
      .i_axil_awprot   (i_axil_awprot),
      .i_axil_wvalid   (i_axil_wvalid),
      .o_axil_wready   (o_axil_wready),
      .i_axil_wdata    (i_axil_wdata),
      .i_axil_wstrb    (i_axil_wstrb),
      .o_axil_bvalid   (o_axil_bvalid),
      .i_axil_bready   (i_axil_bready),
      .o_axil_bresp    (o_axil_bresp),
      .i_axil_arvalid  (i_axil_arvalid),
      .o_axil_arready  (o_axil_arready),
      .i_axil_araddr   (i_axil_araddr),
      .i_axil_arprot   (i_axil_arprot),
      .o_axil_rvalid   (o_axil_rvalid),
      .i_axil_rready   (i_axil_rready),
      .o_axil_rdata    (o_axil_rdata),
      .o_axil_rresp    (o_axil_rresp),
      .o_rb_req        (rb_req),
      .i_rb_rsp        (rb_rsp_r),
      .o_sweep_active  (sweep_active),
      .o_sweep_addr    (sweep_addr),
      .o_maint_valid   (maint_valid),
      .o_maint         (maint_req),
      .o_maint_long    (maint_long),
      .i_maint_ready   (maint_ready),
      .i_maint_done    (maint_done_r),
      .i_maint_result  (maint_result_r),
      .o_switch_pending(switch_pending),
      .i_active_bank   (active_bank),
      .i_events        (events_all),
      .i_em_hit        (em_hit),
      .i_em_miss       (em_miss),
      .i_tcm_hit       (tcm_hit),
      .i_tcm_miss      (tcm_miss),
      .i_ecc           (ecc_events),
      .o_ctrl          (global_ctrl),
      .o_irq           (o_irq)
  );

  // ===========================================================================
  // Receive and delay line
  // ===========================================================================
  assign s_sb = '{
          ig_port: i_s_ig_port,
          eg_port: i_s_eg_port,
          qid: i_s_qid,
          enq_depth: i_s_enq_depth,
          deq_depth: i_s_deq_depth,
          ig_ts: i_s_ig_ts,
          err: i_s_err
      };

  // The input ready is low in every cycle of reset, the first included,
  // which the register in mi_rx cannot give. The gate sits at the block port,
  // so no path runs from an input of mi_rx to one of its outputs.
  assign o_s_tready = rx_tready & i_rst_n;

  mi_rx u_rx (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_s_tvalid    (i_s_tvalid),
      .o_s_tready    (rx_tready),
      .i_s_tdata     (i_s_tdata),
      .i_s_tkeep     (i_s_tkeep),
      .i_s_tlast     (i_s_tlast),
      .i_s_sof       (i_s_sof),
      .i_s_sb        (s_sb),
      .i_rb_req      (rb_req_r),
      .o_rb_rsp      (rsp_rx),
      .i_sweep_active(sweep_active),
      .i_maint_valid (maint_valid),
      .i_maint       (maint_req),
      .i_maint_long  (maint_long),
      .o_maint_ready (maint_ready),
      .o_slot        (rx_slot),
      .o_dl_push     (dl_push),
      .o_dl_beat     (dl_push_beat),
      .i_dl_used     (9'(dl_used)),
      .i_hrf_pop     (hrf_pop_valid && hrf_pop_ready),
      .o_events      (events_rx)
  );

  mi_fifo_dw #(
      .DEPTH(DL_BEATS),
      .WIDTH($bits(dl_beat_t))
  ) u_delay_line (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(dl_push),
      .o_push_ready(dl_push_ready),
      .i_push_data (dl_push_beat),
      .o_pop_valid (dl_pop_valid),
      .i_pop_ready (dl_pop_ready),
      .o_pop_data  (dl_pop_beat),
      .o_used      (dl_used)
  );

  // ===========================================================================
  // Header path
  // ===========================================================================
  mi_prs u_prs (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_slot          (rx_slot),
      .o_slot          (stage_slot[0]),
      .o_side          (prs_side),
      .i_rb_req        (rb_req_r),
      .o_rb_rsp        (rsp_prs),
      .i_switch_pending(switch_pending),
      .o_active_bank   (active_bank)
  );

  for (genvar s = 0; s < NUM_STAGES; s++) begin : g_stage
    mi_stage #(
        .STAGE(s)
    ) u_stage (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_slot        (stage_slot[s]),
        .o_slot        (stage_slot[s+1]),
        .i_rb_req      (rb_req_r),
        .o_rb_rsp      (rsp_stage[s]),
        .i_sweep_active(sweep_active),
        .i_sweep_addr  (sweep_addr),
        .o_ecc         (ecc_events[s*RAMS_PER_STAGE+:RAMS_PER_STAGE]),
        .o_em_hit      (em_hit[s]),
        .o_em_miss     (em_miss[s]),
        .o_tcm_hit     (tcm_hit[s]),
        .o_tcm_miss    (tcm_miss[s])
    );
  end

  mi_tmd u_tmd (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_time_ns (i_time_ns),
      .i_slot    (stage_slot[NUM_STAGES]),
      .o_slot    (tmd_slot),
      .o_tel     (tmd_tel),
      .i_rb_req  (rb_req_r),
      .o_rb_rsp  (rsp_tmd),
      .o_node_id (node_id),
      .i_tx_beat (tx_beat),
      .i_tx_lport(tx_lport),
      .i_tx_bytes(tx_bytes),
      .o_events  (events_tmd)
  );

  mi_fw u_fw (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_time_ns     (i_time_ns),
      .i_slot        (stage_slot[NUM_STAGES]),
      .i_fw_enable   (global_ctrl.fw_enable),
      .o_report      (fw_report),
      .o_reasons     (fw_reasons),
      .o_collector   (fw_collector),
      .o_maint       (fw_maint),
      .i_rb_req      (rb_req_r),
      .o_rb_rsp      (rsp_fw),
      .i_sweep_active(sweep_active),
      .i_sweep_addr  (sweep_addr),
      .o_ecc         (ecc_events[RAM_FW])
  );

  // ===========================================================================
  // End of header path
  // ===========================================================================
  // mi_fw takes one cycle more than mi_tmd, so the mi_tmd result waits for
  // it here
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tail_kind_r <= SLOT_EMPTY;
    end else begin
      tail_kind_r <= tmd_slot.kind;
    end
  end

  always_ff @(posedge i_clk) begin
    tail_slot_r <= tmd_slot;
    tail_tel_r  <= tmd_tel;
  end

  // ===========================================================================
  // Side fields
  // ===========================================================================
  // The container locations leave the header path at mi_prs and wait here.
  // The path has a fixed length and drops no frame, so the head entry always
  // belongs to the frame that reaches the header-result FIFO.
  assign side_push = (stage_slot[0].kind == SLOT_FRAME);

  mi_fifo_dw #(
      .DEPTH(SIDE_DEPTH),
      .WIDTH($bits(hp_side_t))
  ) u_side (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(side_push),
      .o_push_ready(side_push_ready),
      .i_push_data (prs_side),
      .o_pop_valid (side_valid),
      .i_pop_ready (hrf_push),
      .o_pop_data  (side_head),
      .o_used      (side_used)
  );

  // ===========================================================================
  // Header result
  // ===========================================================================
  always_comb begin
    hrf_push_entry           = '0;
    hrf_push_entry.hv        = tail_slot_r.body.hv[NUM_CONT-1:0];
    hrf_push_entry.dirty     = tail_slot_r.dirty;
    hrf_push_entry.loc       = side_head.loc;
    hrf_push_entry.meta      = tail_slot_r.meta;
    hrf_push_entry.tel       = tail_tel_r;
    hrf_push_entry.tel.report    = fw_report;
    hrf_push_entry.tel.reasons   = fw_reasons;
    hrf_push_entry.tel.collector = fw_collector;
  end

  assign hrf_push   = (tail_kind_r == SLOT_FRAME);
  assign maint_done = (tail_kind_r == SLOT_MAINT);

  always_comb begin
    maint_result = tail_slot_r.body.maint.req;
    if (tail_slot_r.body.maint.req.table_id inside {TBL_FW_REC, TBL_FW_QUEUE}) begin
      maint_result = fw_maint;
    end
  end

  // The returning slot is registered before mi_csr, because the table
  // decode above drives the select of the whole request word. A table
  // command completes one cycle later for it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      maint_done_r <= 1'b0;
    end else begin
      maint_done_r <= maint_done;
    end
  end

  always_ff @(posedge i_clk) begin
    maint_result_r <= maint_result;
  end

  mi_fifo_dw #(
      .DEPTH(HRF_DEPTH),
      .WIDTH($bits(hrf_entry_t))
  ) u_hrf (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(hrf_push),
      .o_push_ready(hrf_push_ready),
      .i_push_data (hrf_push_entry),
      .o_pop_valid (hrf_pop_valid),
      .i_pop_ready (hrf_pop_ready),
      .o_pop_data  (hrf_pop_entry),
      .o_used      (hrf_used)
  );

  // ===========================================================================
  // Deparser and output
  // ===========================================================================
  mi_dep u_dep (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_hrf_valid(hrf_pop_valid),
      .i_hrf      (hrf_pop_entry),
      .o_hrf_ready(hrf_pop_ready),
      .i_dl_valid (dl_pop_valid),
      .i_dl_beat  (dl_pop_beat),
      .o_dl_ready (dl_pop_ready),
      .o_m_tvalid (o_m_tvalid),
      .i_m_tready (i_m_tready),
      .o_m_tdata  (o_m_tdata),
      .o_m_tkeep  (o_m_tkeep),
      .o_m_tlast  (o_m_tlast),
      .o_m_sof    (o_m_sof),
      .o_m_eg_port(o_m_eg_port),
      .o_m_qid    (o_m_qid),
      .o_m_err    (o_m_err),
      .o_m_bytes  (tx_bytes),
      .o_rpt_valid(rpt_valid),
      .o_rpt      (rpt_req),
      .o_events   (events_dep)
  );

  // Output bytes per local port, for utilization
  assign tx_beat  = o_m_tvalid && i_m_tready;
  assign tx_lport = o_m_sof ? o_m_eg_port[LPORT_W-1:0] : tx_lport_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tx_lport_r <= '0;
    end else if (tx_beat && o_m_sof) begin
      tx_lport_r <= o_m_eg_port[LPORT_W-1:0];
    end
  end

  // ===========================================================================
  // Reports
  // ===========================================================================
  mi_rpt u_rpt (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_time_ns    (i_time_ns),
      .i_req_valid  (rpt_valid),
      .i_req        (rpt_req),
      .o_r_tvalid   (o_r_tvalid),
      .i_r_tready   (i_r_tready),
      .o_r_tdata    (o_r_tdata),
      .o_r_tkeep    (o_r_tkeep),
      .o_r_tlast    (o_r_tlast),
      .o_r_sof      (o_r_sof),
      .o_r_collector(o_r_collector),
      .i_rpt_enable (global_ctrl.rpt_enable),
      .i_node_id    (node_id),
      .i_rb_req     (rb_req_r),
      .o_rb_rsp     (rsp_rpt),
      .o_events     (events_rpt)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================
  if (SIDE_DEPTH < SIDE_LAT) begin : g_side_depth_check
    $error("mi_top: SIDE_DEPTH is below the header-path frames in flight");
  end

  if (FW_LAT != TMD_LAT + 1) begin : g_tail_check
    $error("mi_top: the end of the header path waits one cycle for mi_fw");
  end

`ifndef SYNTHESIS
  logic [15:0] hrf_tag_expected;
  logic [NUM_STAGES-1:0] rsp_stage_acks;

  always_comb begin
    for (int s = 0; s < NUM_STAGES; s++) begin
      rsp_stage_acks[s] = rsp_stage[s].ack;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hrf_tag_expected <= '0;
    end else if (hrf_pop_valid && hrf_pop_ready) begin
      hrf_tag_expected <= hrf_tag_expected + 16'd1;
    end
  end

  // Register bus: one unit answers, exactly one cycle after the request
  // register, and nothing answers without a request
  logic [NUM_STAGES+4:0] rb_acks;
  assign rb_acks = {rsp_rx.ack, rsp_prs.ack, rsp_tmd.ack, rsp_fw.ack, rsp_rpt.ack, rsp_stage_acks};

  a_rb_one_answer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(rb_acks));
  a_rb_answer_timed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rb_rsp != '0 |-> $past(rb_req_r.valid));
  a_rb_request_staged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rb_req_r.valid |-> $past(rb_req.valid));

  // Credits keep both FIFOs from overflowing
  a_dl_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dl_push |-> dl_push_ready);
  a_hrf_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hrf_push |-> hrf_push_ready);
  a_hrf_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hrf_used <= HRF_USED_W'(HRF_DEPTH));
  // The side FIFO is never empty when a frame leaves the header path
  a_side_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) side_push |-> side_push_ready);
  a_side_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(side_used) <= SIDE_LAT);
  a_side_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      hrf_push |-> side_valid && side_head.tag == tail_slot_r.meta.tag);
  // Every result has its frame in the delay line
  a_join_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      hrf_pop_valid && hrf_pop_ready |-> hrf_pop_entry.meta.tag == hrf_tag_expected);
`endif

endmodule
