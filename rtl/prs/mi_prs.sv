// =============================================================================
// mi_prs.sv : parser, parse steps and container extraction
// =============================================================================

module mi_prs
  import mi_pkg::*;
  import mi_prs_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  rx_slot_t                  i_slot,
    output hp_slot_t                  o_slot,
    output hp_side_t                  o_side,
    input  rb_req_t                   i_rb_req,
    output rb_rsp_t                   o_rb_rsp,
    input  logic                      i_switch_pending,
    output logic                      o_active_bank,
    input  logic     [NUM_LPORTS-1:0] i_sink_ports
);

  if (EXTRA_STAGES < 0) begin : g_latency_check
    $error("mi_prs: PRS_LAT is too short for PRS_STEPS");
  end

  // ===========================================================================
  // Parse banks
  // ===========================================================================
  prs_bank_t [1:0] banks;
  logic            active_bank;
  logic            bank_switch;

  assign bank_switch = (i_slot.kind == SLOT_MAINT) && (i_slot.maint.table_id == TBL_BANK);

  mi_prs_bank u_bank (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_rb_req        (i_rb_req),
      .o_rb_rsp        (o_rb_rsp),
      .i_switch_pending(i_switch_pending),
      .i_bank_switch   (bank_switch),
      .o_banks         (banks),
      .o_active_bank   (active_bank)
  );

  assign o_active_bank = active_bank;

  // The window end comes from len_final and rx_len
  logic unused_slot;
  assign unused_slot = ^i_slot.win_bytes;

  // ===========================================================================
  // Entry
  // ===========================================================================
  pg_entry_t   [1:0][ PG_ENTRIES-1:0] graph;
  cmap_entry_t [1:0][   NUM_CONT-1:0] cmap;
  logic        [1:0][SHIM_PORT_W-1:0] shim_port;
  prs_dscp_t   [1:0]                  dscp;

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      graph[b]     = banks[b].graph;
      cmap[b]      = banks[b].cmap;
      shim_port[b] = banks[b].shim_port;
      dscp[b]      = banks[b].dscp;
    end
  end

  slot_kind_e [PRS_STEPS:0]            step_kind;
  logic       [PRS_STEPS:0]            step_active;
  prs_ctx_t   [PRS_STEPS:0]            step_ctx;
  prs_info_t  [PRS_STEPS:0]            step_info;
  logic       [PRS_STEPS:0][WIN_W-1:0] step_window;
  maint_t                              entry_maint;
  prs_init_t                           init;

  assign init = banks[active_bank].init;

  // The maintenance field rides in the window of slots that are not frames.
  always_comb begin
    entry_maint = i_slot.maint;
    if (bank_switch) begin
      entry_maint.done = 1'b1;
    end
  end

  // Bytes past a frame that ended within the window read as zero.
  always_comb begin
    step_window[0] = '0;
    if (i_slot.kind == SLOT_FRAME) begin
      for (int i = 0; i < WIN_BYTES; i++) begin
        if (!i_slot.len_final || LEN_W'(i) < i_slot.rx_len) begin
          step_window[0][i*8+:8] = i_slot.window[i*8+:8];
        end
      end
    end else begin
      step_window[0][MAINT_W-1:0] = entry_maint;
    end
  end

  always_comb begin
    step_kind[0]           = i_slot.kind;
    step_active[0]         = (i_slot.kind == SLOT_FRAME) && (i_slot.rx == '0);
    step_info[0].sb        = i_slot.sb;
    step_info[0].rx_len    = i_slot.rx_len;
    step_info[0].len_final = i_slot.len_final;
    step_info[0].rx        = i_slot.rx;
    step_info[0].bank      = active_bank;
    step_info[0].tag       = i_slot.tag;
    step_ctx[0]            = '0;
    step_ctx[0].state      = init.state;
    step_ctx[0].key_off    = init.key_off;
    step_ctx[0].len_off    = init.len_off;
  end

  // ===========================================================================
  // Parse steps
  // ===========================================================================
  for (genvar s = 0; s < PRS_STEPS; s++) begin : g_step
    mi_prs_step u_step (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_graph    (graph),
        .i_shim_port(shim_port),
        .i_dscp     (dscp),
        .i_kind     (step_kind[s]),
        .i_active   (step_active[s]),
        .i_ctx      (step_ctx[s]),
        .i_info     (step_info[s]),
        .i_window   (step_window[s]),
        .o_kind     (step_kind[s+1]),
        .o_active   (step_active[s+1]),
        .o_ctx      (step_ctx[s+1]),
        .o_info     (step_info[s+1]),
        .o_window   (step_window[s+1])
    );
  end

  // ===========================================================================
  // Extraction
  // ===========================================================================
  hp_slot_t extract_slot;
  hp_side_t extract_side;

  mi_prs_extract u_extract (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_cmap      (cmap),
      .i_kind      (step_kind[PRS_STEPS]),
      .i_active    (step_active[PRS_STEPS]),
      .i_ctx       (step_ctx[PRS_STEPS]),
      .i_info      (step_info[PRS_STEPS]),
      .i_window    (step_window[PRS_STEPS]),
      .i_sink_ports(i_sink_ports),
      .o_slot      (extract_slot),
      .o_side      (extract_side)
  );

  // ===========================================================================
  // Latency padding
  // ===========================================================================
  if (EXTRA_STAGES > 0) begin : g_pad
    slot_kind_e [EXTRA_STAGES-1:0] pad_kind_r;
    hp_slot_t   [EXTRA_STAGES-1:0] pad_r;
    hp_side_t   [EXTRA_STAGES-1:0] pad_side_r;

    // Only the kind is reset, the rest is data.
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        pad_kind_r <= {EXTRA_STAGES{SLOT_EMPTY}};
      end else begin
        pad_kind_r[0] <= extract_slot.kind;
        for (int p = 1; p < EXTRA_STAGES; p++) begin
          pad_kind_r[p] <= pad_kind_r[p-1];
        end
      end
    end

    // The sink bit is taken again into the last register, so SINK_PORTS is
    // sampled as the slot leaves, as without padding.
    slot_kind_e pad_last_kind;
    hp_slot_t   pad_last;

    if (EXTRA_STAGES > 1) begin : g_last_from_pad
      assign pad_last_kind = pad_kind_r[EXTRA_STAGES-2];
      assign pad_last      = pad_r[EXTRA_STAGES-2];
    end else begin : g_last_from_extract
      assign pad_last_kind = extract_slot.kind;
      assign pad_last      = extract_slot;
    end

    hp_slot_t pad_last_sink;

    always_comb begin
      pad_last_sink = pad_last;
      pad_last_sink.ctrl.sink = (pad_last_kind == SLOT_FRAME) &&
          i_sink_ports[pad_last.meta.sb.eg_port[LPORT_W-1:0]];
    end

    always_ff @(posedge i_clk) begin
      pad_r[0]      <= extract_slot;
      pad_side_r[0] <= extract_side;
      for (int p = 1; p < EXTRA_STAGES; p++) begin
        pad_r[p]      <= pad_r[p-1];
        pad_side_r[p] <= pad_side_r[p-1];
      end
      pad_r[EXTRA_STAGES-1] <= pad_last_sink;
    end

    always_comb begin
      o_slot      = pad_r[EXTRA_STAGES-1];
      o_slot.kind = pad_kind_r[EXTRA_STAGES-1];
    end

    assign o_side = pad_side_r[EXTRA_STAGES-1];

    logic unused_kind;
    assign unused_kind = ^pad_r[EXTRA_STAGES-1].kind;
  end else begin : g_no_pad
    assign o_slot = extract_slot;
    assign o_side = extract_side;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
  logic [$clog2(PRS_LAT+1)-1:0] warm_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      warm_r <= '0;
    end else if (32'(warm_r) < PRS_LAT) begin
      warm_r <= warm_r + 1'b1;
    end
  end

  // The kind is two bits wide, so its history costs little in simulation.
  /* verilator lint_off TICKCOUNT */
  a_latency_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(warm_r) >= PRS_LAT |-> o_slot.kind == $past(
      i_slot.kind, PRS_LAT
  ))
  else
    $error(
        "mi_prs: slot kind %0d out, %0d in %0d cycles before",
        o_slot.kind,
        $past(
            i_slot.kind, PRS_LAT
        ),
        PRS_LAT
    );
  /* verilator lint_on TICKCOUNT */

  a_empty_after_reset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(warm_r) < PRS_LAT |-> o_slot.kind == SLOT_EMPTY)
  else $error("mi_prs: slot out within %0d cycles of reset", PRS_LAT);

  a_frame_clean :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_slot.kind == SLOT_FRAME |-> o_slot.dirty == '0 && o_slot.ctrl.pred == '0 &&
      o_slot.ctrl.collector == '0 && !o_slot.ctrl.ins_disable && !o_slot.ctrl.fw_enable)
  else $error("mi_prs: frame leaves with dirty or control bits set");

  // The sink bit follows SINK_PORTS of the cycle before the slot leaves
  logic [NUM_LPORTS-1:0] sink_ports_r;

  always_ff @(posedge i_clk) begin
    sink_ports_r <= i_sink_ports;
  end

  a_sink_bit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_slot.kind == SLOT_FRAME |->
      o_slot.ctrl.sink == sink_ports_r[o_slot.meta.sb.eg_port[LPORT_W-1:0]])
  else $error("mi_prs: sink bit differs from SINK_PORTS of the egress port");

  a_side_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_slot.kind == SLOT_FRAME |-> o_side.tag == o_slot.meta.tag)
  else $error("mi_prs: side fields out of step with the slot");

  a_block_fields :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_slot.kind == SLOT_FRAME && !o_slot.meta.prs.shim_found |->
      o_slot.meta.shim_off == '0 && o_slot.meta.shim == '0 && o_slot.meta.tel0 == '0 &&
      o_slot.meta.tel1 == '0)
  else $error("mi_prs: telemetry block fields set without a block");

  a_bypass_unparsed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_slot.kind == SLOT_FRAME && o_slot.meta.rx != '0 |->
      o_slot.meta.hdr == '0 && o_slot.body.hv == '0 && o_slot.meta.prs == '0)
  else $error("mi_prs: bypass frame carries parse results");

endmodule
