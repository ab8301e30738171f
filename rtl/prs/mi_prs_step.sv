// =============================================================================
// mi_prs_step.sv : one parse step over two cycles
// =============================================================================

module mi_prs_step
  import mi_pkg::*;
  import mi_prs_pkg::*;
(
    input  logic                                    i_clk,
    input  logic                                    i_rst_n,
    input  pg_entry_t  [      1:0][ PG_ENTRIES-1:0] i_graph,
    input  logic       [      1:0][SHIM_PORT_W-1:0] i_shim_port,
    input  prs_dscp_t  [      1:0]                  i_dscp,
    input  slot_kind_e                              i_kind,
    input  logic                                    i_active,
    input  prs_ctx_t                                i_ctx,
    input  prs_info_t                               i_info,
    input  logic       [WIN_W-1:0]                  i_window,
    output slot_kind_e                              o_kind,
    output logic                                    o_active,
    output prs_ctx_t                                o_ctx,
    output prs_info_t                               o_info,
    output logic       [WIN_W-1:0]                  o_window
);

  // ===========================================================================
  // Cycle 1: end checks of the previous header, byte selects
  // ===========================================================================
  logic      [HEND_W-1:0] hdr_end;
  prs_walk_t              walk;
  prs_ctx_t               ctx_sel;
  logic                   active_sel;

  assign hdr_end = prs_header_end(i_ctx.offset, i_ctx.len_base, i_ctx.len_field);

  always_comb begin
    walk           = prs_close(i_info.len_final, i_info.rx_len, i_active, i_ctx);
    ctx_sel        = walk.ctx;
    active_sel     = walk.active;
    ctx_sel.offset = hdr_end[HOFF_W-1:0];

    // Accept, truncated, window end
    if (active_sel) begin
      if (ctx_sel.state == PG_STATE_W'(PG_ACCEPT)) begin
        active_sel = 1'b0;
      end else if (i_info.len_final && hdr_end >= HEND_W'(i_info.rx_len)) begin
        ctx_sel.result.truncated = 1'b1;
        active_sel               = 1'b0;
      end else if (hdr_end >= HEND_W'(WIN_BYTES)) begin
        ctx_sel.result.parse_err = 1'b1;
        active_sel               = 1'b0;
      end
    end
  end

  // Addresses sum the previous offset and length again in nine bits, beside
  // the end checks. A header end of 256 or more has stopped the walk, so the
  // wrap does not matter.
  logic [        HOFF_W-1:0] hdr_addr;
  logic [        HOFF_W-1:0] key_addr;
  logic [        HOFF_W-1:0] len_addr;
  logic [PG_LOOKAHEAD_W-1:0] lookahead;
  logic [ PG_LEN_BYTE_W-1:0] len_byte;
  logic [              15:0] lead_bytes;

  assign hdr_addr = i_ctx.offset + HOFF_W'(i_ctx.len_base) + i_ctx.len_field[HOFF_W-1:0];
  assign key_addr = i_ctx.offset + HOFF_W'(i_ctx.len_base) + i_ctx.len_field[HOFF_W-1:0] +
      HOFF_W'(i_ctx.key_off);
  assign len_addr = i_ctx.offset + HOFF_W'(i_ctx.len_base) + i_ctx.len_field[HOFF_W-1:0] +
      HOFF_W'(i_ctx.len_off);

  mi_prs_pick #(
      .BYTES(PG_LOOKAHEAD_W / 8),
      .ALIGN(1)
  ) u_pick_key (
      .i_window(i_window),
      .i_offset(key_addr),
      .o_data  (lookahead)
  );

  mi_prs_pick #(
      .BYTES(1),
      .ALIGN(1)
  ) u_pick_len (
      .i_window(i_window),
      .i_offset(len_addr),
      .o_data  (len_byte)
  );

  mi_prs_pick #(
      .BYTES(2),
      .ALIGN(2)
  ) u_pick_lead (
      .i_window(i_window),
      .i_offset(hdr_addr),
      .o_data  (lead_bytes)
  );

  logic unused_lead;
  assign unused_lead = ^{lead_bytes[15:12], lead_bytes[1:0]};

  // Key flags
  prs_dscp_t dscp_cfg;
  logic      port_flag;
  logic      dscp_flag;

  assign dscp_cfg = i_dscp[i_info.bank];
  assign port_flag = (lookahead[SHIM_PORT_W-1:0] == i_shim_port[i_info.bank]);
  assign dscp_flag = ctx_sel.dscp_valid && (((ctx_sel.dscp ^ dscp_cfg.value) & dscp_cfg.mask) == '0);

  // ===========================================================================
  // Cycle 1 registers
  // ===========================================================================
  slot_kind_e                      kind_sel_r;
  logic                            active_sel_r;
  prs_ctx_t                        ctx_sel_r;
  prs_info_t                       info_sel_r;
  logic       [         WIN_W-1:0] window_sel_r;
  logic       [PG_LOOKAHEAD_W-1:0] lookahead_r;
  logic       [ PG_LEN_BYTE_W-1:0] len_byte_r;
  logic       [    DSCP_RAW_W-1:0] dscp_raw_r;
  logic                            port_flag_r;
  logic                            dscp_flag_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      kind_sel_r   <= SLOT_EMPTY;
      active_sel_r <= 1'b0;
    end else begin
      kind_sel_r   <= i_kind;
      active_sel_r <= active_sel;
    end
  end

  // IPv4 DSCP is byte 1 bits 7:2, IPv6 DSCP is byte 0 bits 3:0 and byte 1
  // bits 7:6, so ten bits of the first two bytes cover both.
  always_ff @(posedge i_clk) begin
    ctx_sel_r    <= ctx_sel;
    info_sel_r   <= i_info;
    window_sel_r <= i_window;
    lookahead_r  <= lookahead;
    len_byte_r   <= len_byte;
    dscp_raw_r   <= {lead_bytes[11:8], lead_bytes[7:2]};
    port_flag_r  <= port_flag;
    dscp_flag_r  <= dscp_flag;
  end

  // ===========================================================================
  // Cycle 2: match and winner in both banks, length field
  // ===========================================================================
  // Each bank has its own comparators and winner tree, and the frame's bank
  // picks between the two winners. A bank multiplexer ahead of the
  // comparators would put a select with thousands of loads on this path.
  localparam int NODES = 2 * PG_ENTRIES;

  pg_key_t                                         key;
  logic        [              1:0][PG_ENTRIES-1:0] hit;
  logic        [              1:0][     NODES-1:1] node_any;
  prs_action_t [              1:0][     NODES-1:1] node_action;
  logic                                            any_hit;
  prs_action_t                                     winner;
  logic        [PG_LEN_BYTE_W-1:0]                 field_bits;
  logic        [       HLEN_W-1:0]                 field;

  assign key.state      = ctx_sel_r.state;
  assign key.dscp_match = dscp_flag_r;
  assign key.port_match = port_flag_r;
  assign key.lookahead  = lookahead_r;

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      for (int e = 0; e < PG_ENTRIES; e++) begin
        hit[b][e] = i_graph[b][e].valid &&
            (((key ^ i_graph[b][e].value) & i_graph[b][e].mask) == '0);
      end
    end
  end

  // Lowest hit wins, picked by a balanced tree whose lower child has priority
  always_comb begin
    for (int b = 0; b < 2; b++) begin
      for (int e = 0; e < PG_ENTRIES; e++) begin
        node_any[b][PG_ENTRIES+e]           = hit[b][e];
        node_action[b][PG_ENTRIES+e].index  = PG_IDX_W'(e);
        node_action[b][PG_ENTRIES+e].action = i_graph[b][e].action;
      end
      for (int n = PG_ENTRIES - 1; n >= 1; n--) begin
        node_any[b][n]    = node_any[b][2*n] | node_any[b][2*n+1];
        node_action[b][n] = node_any[b][2*n] ? node_action[b][2*n] : node_action[b][2*n+1];
      end
    end
  end

  assign any_hit    = node_any[info_sel_r.bank][1];
  assign winner     = node_action[info_sel_r.bank][1];

  assign field_bits = (len_byte_r & winner.action.len_mask) >> winner.action.len_shift;
  assign field      = HLEN_W'(field_bits) << winner.action.len_scale;

  // ===========================================================================
  // No match, or the header waits for its end checks in the next step
  // ===========================================================================
  prs_ctx_t ctx_match;
  logic     active_match;

  always_comb begin
    ctx_match    = ctx_sel_r;
    active_match = active_sel_r;
    if (active_sel_r && !any_hit) begin
      active_match = 1'b0;
    end else if (active_sel_r) begin
      ctx_match.rec_valid = 1'b1;
      ctx_match.rec_inst  = winner.action.inst;
      ctx_match.rec_class = winner.action.hclass;
      ctx_match.rec_dscp  = dscp_raw_r;
      ctx_match.len_base  = winner.action.len_base;
      ctx_match.len_field = field;
      ctx_match.state     = winner.action.next_state;
      ctx_match.key_off   = winner.action.next_key_off;
      ctx_match.len_off   = winner.action.next_len_off;
    end
  end

  // ===========================================================================
  // Cycle 2 registers
  // ===========================================================================
  slot_kind_e             kind_r;
  logic                   active_r;
  prs_ctx_t               ctx_r;
  prs_info_t              info_r;
  logic       [WIN_W-1:0] window_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      kind_r   <= SLOT_EMPTY;
      active_r <= 1'b0;
    end else begin
      kind_r   <= kind_sel_r;
      active_r <= active_match;
    end
  end

  always_ff @(posedge i_clk) begin
    ctx_r    <= ctx_match;
    info_r   <= info_sel_r;
    window_r <= window_sel_r;
  end

  assign o_kind   = kind_r;
  assign o_active = active_r;
  assign o_ctx    = ctx_r;
  assign o_info   = info_r;
  assign o_window = window_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  logic [PG_ENTRIES-1:0] frame_hit;

  assign frame_hit = hit[info_sel_r.bank];

  a_step_offset_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      active_sel_r |-> 32'(ctx_sel_r.offset) < WIN_BYTES)
  else $error("mi_prs_step: walking header offset %0d past the window", ctx_sel_r.offset);

  a_step_offset_even :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) active_sel_r |-> !ctx_sel_r.offset[0])
  else $error("mi_prs_step: odd header offset %0d", ctx_sel_r.offset);

  a_step_single_winner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      active_sel_r && any_hit |-> frame_hit[winner.index] &&
      ((frame_hit & ((PG_ENTRIES'(1) << winner.index) - PG_ENTRIES'(1))) == '0))
  else $error("mi_prs_step: entry %0d won over a lower hit", winner.index);

  a_step_active_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) active_r |-> kind_r == SLOT_FRAME)
  else $error("mi_prs_step: walk active on a slot that is not a frame");

endmodule
