// =============================================================================
// mi_top.sv : Marshal-INT egress telemetry pipeline top level
// =============================================================================

module mi_top
  import mi_pkg::*;
  import mi_csr_pkg::*;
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
    output logic [    COLL_W-1:0] o_r_collector,
    // Programming
    input  logic                  i_axil_awvalid,
    output logic                  o_axil_awready,
    input  logic [ RB_ADDR_W-1:0] i_axil_awaddr,
    input  logic [AXI_PROT_W-1:0] i_axil_awprot,
    input  logic                  i_axil_wvalid,
    output logic                  o_axil_wready,
    input  logic [AXI_DATA_W-1:0] i_axil_wdata,
    input  logic [AXI_STRB_W-1:0] i_axil_wstrb,
    output logic                  o_axil_bvalid,
    input  logic                  i_axil_bready,
    output logic [AXI_RESP_W-1:0] o_axil_bresp,
    input  logic                  i_axil_arvalid,
    output logic                  o_axil_arready,
    input  logic [ RB_ADDR_W-1:0] i_axil_araddr,
    input  logic [AXI_PROT_W-1:0] i_axil_arprot,
    output logic                  o_axil_rvalid,
    input  logic                  i_axil_rready,
    output logic [AXI_DATA_W-1:0] o_axil_rdata,
    output logic [AXI_RESP_W-1:0] o_axil_rresp,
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

  // Reset copies, one per unit instance and one for the glue of this level
  localparam int RST_CSR    = 0;
  localparam int RST_RX     = 1;
  localparam int RST_DL     = 2;
  localparam int RST_PRS    = 3;
  localparam int RST_TMD    = 4;
  localparam int RST_FW     = 5;
  localparam int RST_SIDE   = 6;
  localparam int RST_HRF    = 7;
  localparam int RST_DEP    = 8;
  localparam int RST_RPT    = 9;
  localparam int RST_GLUE   = 10;
  localparam int RST_STAGE  = 11;
  localparam int RST_COPIES = RST_STAGE + NUM_STAGES;

  // Register-bus request copies, one per unit that answers
  localparam int REQ_RX     = 0;
  localparam int REQ_PRS    = 1;
  localparam int REQ_TMD    = 2;
  localparam int REQ_FW     = 3;
  localparam int REQ_RPT    = 4;
  localparam int REQ_STAGE  = 5;
  localparam int REQ_COPIES = REQ_STAGE + NUM_STAGES;

  // Reset copy of the unit that takes a request copy
  function automatic int req_reset(input int copy);
    case (copy)
      REQ_RX:  return RST_RX;
      REQ_PRS: return RST_PRS;
      REQ_TMD: return RST_TMD;
      REQ_FW:  return RST_FW;
      REQ_RPT: return RST_RPT;
      default: return RST_STAGE + copy - REQ_STAGE;
    endcase
  endfunction

  logic                                root_rst_n_r;
  logic           [   RST_COPIES-1:0]  unit_rst_n_r;
  logic                                glue_rst_n;
  logic                                ports_open_r;
  logic                                ports_open;

  // Handshakes as the units see them
  logic                                unit_s_tvalid;
  logic                                unit_s_tready;
  logic                                unit_m_tvalid;
  logic                                unit_m_tready;
  logic                                unit_r_tvalid;
  logic                                unit_r_tready;
  logic                                unit_awvalid;
  logic                                unit_awready;
  logic                                unit_wvalid;
  logic                                unit_wready;
  logic                                unit_bvalid;
  logic                                unit_bready;
  logic                                unit_arvalid;
  logic                                unit_arready;
  logic                                unit_rvalid;
  logic                                unit_rready;
  logic                                unit_irq;

  sideband_t                           s_sb;

  rb_req_t                             rb_req;
  rb_req_t        [   REQ_COPIES-1:0]  unit_req_r;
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
  logic           [ SWEEP_ADDR_W-1:0]  sweep_addr;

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
  logic           [   NUM_LPORTS-1:0]  sink_ports;
  tel_result_t                         tail_tel_r;
  logic                                fw_report;
  logic           [        RSN_W-1:0]  fw_reasons;
  logic           [       COLL_W-1:0]  fw_collector;
  maint_t                              fw_maint;
  logic           [       CONT_W-1:0]  node_id;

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

  logic                                blk_push;
  block_info_t                         blk_push_entry;
  logic                                blk_push_ready;
  logic           [   HRF_USED_W-1:0]  blk_used;
  logic                                blk_valid;
  logic                                blk_ready;
  block_info_t                         blk_head;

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
  logic           [   KEEP_CNT_W-1:0]  tx_bytes;

  logic                                rpt_valid;
  rpt_req_t                            rpt_req;
  logic                                rpt_beat_valid;
  logic           [       DATA_W-1:0]  rpt_beat;

  // ===========================================================================
  // Reset tree
  // ===========================================================================
  // i_rst_n is registered once at a root and once more for every unit
  // instance, so every reset path is timed and each copy can be placed with
  // its unit. The copies are equal, and keep stops synthesis from merging
  // them back into one register.
  always_ff @(posedge i_clk) begin
    root_rst_n_r <= i_rst_n;
  end

  for (genvar u = 0; u < RST_COPIES; u++) begin : g_rst_copy
    (* keep *)
    always_ff @(posedge i_clk) begin
      unit_rst_n_r[u] <= root_rst_n_r;
    end
  end

  assign glue_rst_n = unit_rst_n_r[RST_GLUE];

  // ===========================================================================
  // Port gates
  // ===========================================================================
  // The units leave reset RST_LAT cycles after i_rst_n rises and enter it
  // RST_LAT cycles after it falls. Every handshake of the ports is closed by
  // i_rst_n itself from its first low cycle, and by ports_open_r until the
  // units leave reset, so no transfer takes place at a port while a unit
  // behind it is in reset or about to be. The units see the same gated
  // handshakes as the ports.
  always_ff @(posedge i_clk) begin
    ports_open_r <= i_rst_n & root_rst_n_r;
  end

  assign ports_open = i_rst_n & ports_open_r;

  // Frame in
  assign unit_s_tvalid = i_s_tvalid & ports_open;
  assign o_s_tready    = unit_s_tready & ports_open;

  // Frame out
  assign o_m_tvalid    = unit_m_tvalid & ports_open;
  assign unit_m_tready = i_m_tready & ports_open;

  // Report out
  assign o_r_tvalid    = unit_r_tvalid & ports_open;
  assign unit_r_tready = i_r_tready & ports_open;

  // Programming
  assign unit_awvalid   = i_axil_awvalid & ports_open;
  assign o_axil_awready = unit_awready & ports_open;
  assign unit_wvalid    = i_axil_wvalid & ports_open;
  assign o_axil_wready  = unit_wready & ports_open;
  assign o_axil_bvalid  = unit_bvalid & ports_open;
  assign unit_bready    = i_axil_bready & ports_open;
  assign unit_arvalid   = i_axil_arvalid & ports_open;
  assign o_axil_arready = unit_arready & ports_open;
  assign o_axil_rvalid  = unit_rvalid & ports_open;
  assign unit_rready    = i_axil_rready & ports_open;
  assign o_irq          = unit_irq & ports_open;

  // ===========================================================================
  // Configuration
  // ===========================================================================
  // The register bus is registered here, between mi_csr and the units, once
  // each way. The request is registered once for every unit that answers,
  // so each copy can be placed with its unit, and the OR of the answers gets
  // a cycle of its own before mi_csr. mi_csr expects the answer RB_LAT
  // cycles after its request and delays its own registers to match. The
  // copies are equal, and keep stops synthesis from merging them, as in the
  // reset tree.
  always_comb begin
    rb_rsp = rsp_rx | rsp_prs | rsp_tmd | rsp_fw | rsp_rpt;
    for (int s = 0; s < NUM_STAGES; s++) begin
      rb_rsp = rb_rsp | rsp_stage[s];
    end
  end

  for (genvar u = 0; u < REQ_COPIES; u++) begin : g_req_copy
    (* keep *)
    always_ff @(posedge i_clk) begin
      if (!unit_rst_n_r[req_reset(u)]) begin
        unit_req_r[u] <= '0;
      end else begin
        unit_req_r[u] <= rb_req;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!glue_rst_n) begin
      rb_rsp_r <= '0;
    end else begin
      rb_rsp_r <= rb_rsp;
    end
  end

  assign events_all = events_rx | events_tmd | events_dep | events_rpt;

  mi_csr u_csr (
      .i_clk           (i_clk),
      .i_rst_n         (unit_rst_n_r[RST_CSR]),
      .i_axil_awvalid  (unit_awvalid),
      .o_axil_awready  (unit_awready),
      .i_axil_awaddr   (i_axil_awaddr),
      .i_axil_awprot   (i_axil_awprot),
      .i_axil_wvalid   (unit_wvalid),
      .o_axil_wready   (unit_wready),
      .i_axil_wdata    (i_axil_wdata),
      .i_axil_wstrb    (i_axil_wstrb),
      .o_axil_bvalid   (unit_bvalid),
      .i_axil_bready   (unit_bready),
      .o_axil_bresp    (o_axil_bresp),
      .i_axil_arvalid  (unit_arvalid),
      .o_axil_arready  (unit_arready),
      .i_axil_araddr   (i_axil_araddr),
      .i_axil_arprot   (i_axil_arprot),
      .o_axil_rvalid   (unit_rvalid),
      .i_axil_rready   (unit_rready),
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
      .o_irq           (unit_irq)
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

  mi_rx u_rx (
      .i_clk         (i_clk),
      .i_rst_n       (unit_rst_n_r[RST_RX]),
      .i_s_tvalid    (unit_s_tvalid),
      .o_s_tready    (unit_s_tready),
      .i_s_tdata     (i_s_tdata),
      .i_s_tkeep     (i_s_tkeep),
      .i_s_tlast     (i_s_tlast),
      .i_s_sof       (i_s_sof),
      .i_s_sb        (s_sb),
      .i_rb_req      (unit_req_r[REQ_RX]),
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
      .i_rst_n     (unit_rst_n_r[RST_DL]),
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
      .i_rst_n         (unit_rst_n_r[RST_PRS]),
      .i_slot          (rx_slot),
      .o_slot          (stage_slot[0]),
      .o_side          (prs_side),
      .i_rb_req        (unit_req_r[REQ_PRS]),
      .o_rb_rsp        (rsp_prs),
      .i_switch_pending(switch_pending),
      .o_active_bank   (active_bank),
      .i_sink_ports    (sink_ports)
  );

  for (genvar s = 0; s < NUM_STAGES; s++) begin : g_stage
    mi_stage #(
        .STAGE(s)
    ) u_stage (
        .i_clk         (i_clk),
        .i_rst_n       (unit_rst_n_r[RST_STAGE+s]),
        .i_slot        (stage_slot[s]),
        .o_slot        (stage_slot[s+1]),
        .i_rb_req      (unit_req_r[REQ_STAGE+s]),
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
      .i_rst_n   (unit_rst_n_r[RST_TMD]),
      .i_time_ns (i_time_ns),
      .i_slot    (stage_slot[NUM_STAGES]),
      .o_slot    (tmd_slot),
      .o_tel     (tmd_tel),
      .i_rb_req  (unit_req_r[REQ_TMD]),
      .o_rb_rsp  (rsp_tmd),
      .o_node_id (node_id),
      .o_sink_ports(sink_ports),
      .i_tx_beat (tx_beat),
      .i_tx_lport(tx_lport),
      .i_tx_bytes(tx_bytes),
      .o_events  (events_tmd)
  );

  mi_fw u_fw (
      .i_clk         (i_clk),
      .i_rst_n       (unit_rst_n_r[RST_FW]),
      .i_time_ns     (i_time_ns),
      .i_slot        (stage_slot[NUM_STAGES]),
      .i_fw_enable   (global_ctrl.fw_enable),
      .i_sink        (tmd_tel.sink),
      .o_report      (fw_report),
      .o_reasons     (fw_reasons),
      .o_collector   (fw_collector),
      .o_maint       (fw_maint),
      .i_rb_req      (unit_req_r[REQ_FW]),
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
    if (!glue_rst_n) begin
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
      .i_rst_n     (unit_rst_n_r[RST_SIDE]),
      .i_push_valid(side_push),
      .o_push_ready(side_push_ready),
      .i_push_data (prs_side),
      .o_pop_valid (side_valid),
      .i_pop_ready (hrf_push),
      .o_pop_data  (side_head),
      .o_used      (side_used)
  );

  // ===========================================================================
  // Telemetry blocks
  // ===========================================================================
  // An entry waits here from the parser output until mi_dep reads its
  // frame's first beat. Its frame is counted against the header-result
  // credits all that time, so HRF_DEPTH entries are enough.
  assign blk_push                = (stage_slot[0].kind == SLOT_FRAME);
  assign blk_push_entry.found    = stage_slot[0].meta.prs.shim_found;
  assign blk_push_entry.shim_off = stage_slot[0].meta.shim_off;
  assign blk_push_entry.shim_len = stage_slot[0].meta.shim[23:16];
  assign blk_push_entry.tag      = stage_slot[0].meta.tag;

  mi_fifo_dw #(
      .DEPTH(HRF_DEPTH),
      .WIDTH($bits(block_info_t))
  ) u_block (
      .i_clk       (i_clk),
      .i_rst_n     (unit_rst_n_r[RST_HRF]),
      .i_push_valid(blk_push),
      .o_push_ready(blk_push_ready),
      .i_push_data (blk_push_entry),
      .o_pop_valid (blk_valid),
      .i_pop_ready (blk_ready),
      .o_pop_data  (blk_head),
      .o_used      (blk_used)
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
    if (!glue_rst_n) begin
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
      .i_rst_n     (unit_rst_n_r[RST_HRF]),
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
      .i_rst_n    (unit_rst_n_r[RST_DEP]),
      .i_hrf_valid(hrf_pop_valid),
      .i_hrf      (hrf_pop_entry),
      .o_hrf_ready(hrf_pop_ready),
      .i_blk_valid(blk_valid),
      .i_blk      (blk_head),
      .o_blk_ready(blk_ready),
      .i_dl_valid (dl_pop_valid),
      .i_dl_beat  (dl_pop_beat),
      .o_dl_ready (dl_pop_ready),
      .o_m_tvalid (unit_m_tvalid),
      .i_m_tready (unit_m_tready),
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
      .o_rpt_beat_valid(rpt_beat_valid),
      .o_rpt_beat (rpt_beat),
      .o_events   (events_dep)
  );

  // Output bytes per local port, for utilization
  assign tx_beat  = unit_m_tvalid && unit_m_tready;
  assign tx_lport = o_m_sof ? o_m_eg_port[LPORT_W-1:0] : tx_lport_r;

  always_ff @(posedge i_clk) begin
    if (!glue_rst_n) begin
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
      .i_rst_n      (unit_rst_n_r[RST_RPT]),
      .i_time_ns    (i_time_ns),
      .i_req_valid  (rpt_valid),
      .i_req        (rpt_req),
      .i_beat_valid (rpt_beat_valid),
      .i_beat       (rpt_beat),
      .o_r_tvalid   (unit_r_tvalid),
      .i_r_tready   (unit_r_tready),
      .o_r_tdata    (o_r_tdata),
      .o_r_tkeep    (o_r_tkeep),
      .o_r_tlast    (o_r_tlast),
      .o_r_sof      (o_r_sof),
      .o_r_collector(o_r_collector),
      .i_rpt_enable (global_ctrl.rpt_enable),
      .i_node_id    (node_id),
      .i_rb_req     (unit_req_r[REQ_RPT]),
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

  if (RST_LAT != 2) begin : g_rst_lat_check
    $error("mi_top: the reset tree is two registers deep, RST_LAT must match");
  end

`ifndef SYNTHESIS
  localparam int RB_UNITS = NUM_STAGES + 5;

  logic [     TAG_W-1:0] hrf_tag_expected;
  logic [NUM_STAGES-1:0] rsp_stage_acks;
  logic [  RB_UNITS-1:0] rb_acks;

  always_comb begin
    for (int s = 0; s < NUM_STAGES; s++) begin
      rsp_stage_acks[s] = rsp_stage[s].ack;
    end
  end

  assign rb_acks = {rsp_rx.ack, rsp_prs.ack, rsp_tmd.ack, rsp_fw.ack, rsp_rpt.ack, rsp_stage_acks};

  always_ff @(posedge i_clk) begin
    if (!glue_rst_n) begin
      hrf_tag_expected <= '0;
    end else if (hrf_pop_valid && hrf_pop_ready) begin
      hrf_tag_expected <= hrf_tag_expected + 1'b1;
    end
  end

  // The reset copies hold their power-on values until i_rst_n has passed the
  // tree, so assertions start only once a held reset reaches the units
  initial begin
    $assertoff;
    repeat (RST_LAT) @(posedge i_clk);
    @(negedge i_clk);
    $asserton;
  end

  // Reset tree and port gates
  a_rst_copies_equal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      unit_rst_n_r == {RST_COPIES{unit_rst_n_r[0]}})
  else $error("mi_top: reset copies differ");

  a_ports_closed_in_reset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ports_open |-> &unit_rst_n_r)
  else $error("mi_top: port open while a unit is in reset");

  // AXI4-Lite master. The master shares i_rst_n, so its valids can fall in
  // the first reset cycle, while mi_csr is still out of reset. These rules
  // are therefore checked here against the port's own reset.
  a_awvalid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_axil_awvalid && !o_axil_awready |=> i_axil_awvalid && $stable(i_axil_awaddr))
  else $error("mi_top: awvalid dropped or awaddr changed before awready");

  a_wvalid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_axil_wvalid && !o_axil_wready |=> i_axil_wvalid && $stable({i_axil_wdata, i_axil_wstrb}))
  else $error("mi_top: wvalid dropped or wdata changed before wready");

  a_arvalid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_axil_arvalid && !o_axil_arready |=> i_axil_arvalid && $stable(i_axil_araddr))
  else $error("mi_top: arvalid dropped or araddr changed before arready");

  // Register bus: one unit answers, exactly one cycle after the request
  // register, and nothing answers without a request
  a_rb_one_answer :
  assert property (@(posedge i_clk) disable iff (!glue_rst_n) $onehot0(rb_acks))
  else $error("mi_top: more than one unit answered on the register bus");

  a_rb_answer_timed :
  assert property (@(posedge i_clk) disable iff (!glue_rst_n)
      rb_rsp != '0 |-> $past(unit_req_r[REQ_RX].valid))
  else $error("mi_top: register bus answer without a request the cycle before");

  a_rb_request_staged :
  assert property (@(posedge i_clk) disable iff (!glue_rst_n)
      unit_req_r[REQ_RX].valid |-> $past(rb_req.valid))
  else $error("mi_top: register bus request register set without a request");

  a_rb_copies_equal :
  assert property (@(posedge i_clk) disable iff (!glue_rst_n)
      unit_req_r == {REQ_COPIES{unit_req_r[REQ_RX]}})
  else $error("mi_top: register bus request copies differ");

  // Credits keep both FIFOs from overflowing
  a_dl_room :
  assert property (@(posedge i_clk) disable iff (!glue_rst_n) dl_push |-> dl_push_ready)
  else $error("mi_top: delay line push while full");

  a_hrf_room :
  assert property (@(posedge i_clk) disable iff (!glue_rst_n) hrf_push |-> hrf_push_ready)
  else $error("mi_top: header-result push while full");

  a_hrf_bound :
  assert property (@(posedge i_clk) disable iff (!glue_rst_n) hrf_used <= HRF_USED_W'(HRF_DEPTH))
  else $error("mi_top: header-result count %0d out of range", hrf_used);

  a_block_room :
  assert property (@(posedge i_clk) disable iff (!glue_rst_n) blk_push |-> blk_push_ready)
  else $error("mi_top: block FIFO push while full");

  a_block_bound :
  assert property (@(posedge i_clk) disable iff (!glue_rst_n) blk_used <= HRF_USED_W'(HRF_DEPTH))
  else $error("mi_top: block FIFO count %0d out of range", blk_used);

  // The side FIFO is never empty when a frame leaves the header path
  a_side_room :
  assert property (@(posedge i_clk) disable iff (!glue_rst_n) side_push |-> side_push_ready)
  else $error("mi_top: side FIFO push while full");

  a_side_bound :
  assert property (@(posedge i_clk) disable iff (!glue_rst_n) 32'(side_used) <= SIDE_LAT)
  else $error("mi_top: side FIFO count %0d above the header-path frames", side_used);

  a_side_head :
  assert property (@(posedge i_clk) disable iff (!glue_rst_n)
      hrf_push |-> side_valid && side_head.tag == tail_slot_r.meta.tag)
  else $error("mi_top: side FIFO head does not belong to the frame at the header-result FIFO");

  // Every result has its frame in the delay line
  a_join_order :
  assert property (@(posedge i_clk) disable iff (!glue_rst_n)
      hrf_pop_valid && hrf_pop_ready |-> hrf_pop_entry.meta.tag == hrf_tag_expected)
  else $error("mi_top: header result %0h out of order, %0h expected", hrf_pop_entry.meta.tag,
              hrf_tag_expected);
`endif

endmodule
