// =============================================================================
// mi_prs_extract.sv : walk close, containers, telemetry words, length
// =============================================================================

module mi_prs_extract
  import mi_pkg::*;
  import mi_prs_pkg::*;
(
    input  logic                                       i_clk,
    input  logic                                       i_rst_n,
    input  cmap_entry_t [           1:0][NUM_CONT-1:0] i_cmap,
    input  slot_kind_e                                 i_kind,
    input  logic                                       i_active,
    input  prs_ctx_t                                   i_ctx,
    input  prs_info_t                                  i_info,
    input  logic        [     WIN_W-1:0]               i_window,
    input  logic        [NUM_LPORTS-1:0]               i_sink_ports,
    output hp_slot_t                                   o_slot,
    output hp_side_t                                   o_side
);

  localparam logic [LEN_W-1:0] LEN_MAX = '1;
  localparam int IP_LEN_W = 17;
  localparam int IPV6_HDR_BYTES = 40;
  localparam int WORD_BYTES = 4;
  localparam int CONT_ADDR_W = HOFF_W + 1;

  // ===========================================================================
  // Cycle 1: end checks of the last header, step limit
  // ===========================================================================
  prs_walk_t   walk;
  prs_result_t result_close;

  always_comb begin
    walk         = prs_close(i_info.len_final, i_info.rx_len, i_active, i_ctx);
    result_close = walk.ctx.result;
    if (walk.active && walk.ctx.state != PG_STATE_W'(PG_ACCEPT)) begin
      result_close.parse_err = 1'b1;
    end
  end

  // Walk fields that no later header needs
  logic unused_walk;
  assign unused_walk = ^{
    walk.ctx.state,
    walk.ctx.offset,
    walk.ctx.len_base,
    walk.ctx.len_field,
    walk.ctx.key_off,
    walk.ctx.len_off,
    walk.ctx.rec_inst,
    walk.ctx.rec_class,
    walk.ctx.rec_dscp,
    walk.ctx.rec_valid,
    walk.ctx.dscp_valid,
    walk.ctx.dscp,
    walk.ctx.tel_expect
  };

  // ===========================================================================
  // Slot kind through the three cycles
  // ===========================================================================
  // Only the kind is reset, the rest is data.
  slot_kind_e kind_close_r;
  slot_kind_e kind_addr_r;
  slot_kind_e kind_out_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      kind_close_r <= SLOT_EMPTY;
      kind_addr_r  <= SLOT_EMPTY;
      kind_out_r   <= SLOT_EMPTY;
    end else begin
      kind_close_r <= i_kind;
      kind_addr_r  <= kind_close_r;
      kind_out_r   <= kind_addr_r;
    end
  end

  prs_result_t             result_close_r;
  prs_info_t               info_close_r;
  logic        [WIN_W-1:0] window_close_r;

  always_ff @(posedge i_clk) begin
    result_close_r <= result_close;
    info_close_r   <= i_info;
    window_close_r <= i_window;
  end

  // ===========================================================================
  // Cycle 2: container addresses
  // ===========================================================================
  cmap_entry_t [NUM_CONT-1:0]                  cmap;
  logic        [NUM_CONT-1:0][CONT_ADDR_W-1:0] cont_addr;
  logic        [NUM_CONT-1:0]                  cont_ok;
  logic        [  HOFF_W-1:0]                  ip_len_addr;
  logic        [  HOFF_W-1:0]                  ip_base;

  assign cmap = i_cmap[info_close_r.bank];

  // The four bytes must lie inside the window and inside a frame that ended
  // within it, whatever the byte mask.
  always_comb begin
    for (int c = 0; c < NUM_CONT; c++) begin
      cont_addr[c] = CONT_ADDR_W'(result_close_r.hdr[cmap[c].inst].offset) +
          CONT_ADDR_W'({cmap[c].word, 2'b00});
      cont_ok[c] = cmap[c].valid && result_close_r.hdr[cmap[c].inst].valid &&
          (cont_addr[c] + CONT_ADDR_W'(WORD_BYTES) <= CONT_ADDR_W'(WIN_BYTES)) &&
          (!info_close_r.len_final ||
           (LEN_W'(cont_addr[c]) + LEN_W'(WORD_BYTES) <= info_close_r.rx_len));
    end
  end

  // IPv4 total length at bytes 2-3, IPv6 payload length at bytes 4-5
  assign ip_len_addr = HOFF_W'(result_close_r.ip_offset) +
      (result_close_r.ip_v6 ? HOFF_W'(4) : HOFF_W'(2));
  assign ip_base = HOFF_W'(result_close_r.ip_offset) +
      (result_close_r.ip_v6 ? HOFF_W'(IPV6_HDR_BYTES) : HOFF_W'(0));

  prs_result_t                                result_addr_r;
  prs_info_t                                  info_addr_r;
  logic        [   WIN_W-1:0]                 window_addr_r;
  logic        [NUM_CONT-1:0][ WIN_OFF_W-1:0] cont_addr_r;
  logic        [NUM_CONT-1:0]                 cont_ok_r;
  logic        [NUM_CONT-1:0][CONT_BYTES-1:0] cont_mask_r;
  logic        [  HOFF_W-1:0]                 ip_len_addr_r;
  logic        [  HOFF_W-1:0]                 ip_base_r;

  always_ff @(posedge i_clk) begin
    result_addr_r <= result_close_r;
    info_addr_r   <= info_close_r;
    window_addr_r <= window_close_r;
    for (int c = 0; c < NUM_CONT; c++) begin
      cont_addr_r[c] <= cont_addr[c][WIN_OFF_W-1:0];
      cont_mask_r[c] <= cmap[c].byte_mask;
    end
    cont_ok_r     <= cont_ok;
    ip_len_addr_r <= ip_len_addr;
    ip_base_r     <= ip_base;
  end

  // The outer IP header is already folded into the length addresses.
  logic unused_ip;
  assign unused_ip = ^{result_addr_r.ip_v6, result_addr_r.ip_offset};

  // ===========================================================================
  // Cycle 3: byte selects
  // ===========================================================================
  logic [NUM_CONT-1:0][CONT_W-1:0] cont_raw;
  logic [NUM_CONT-1:0][CONT_W-1:0] cont_value;
  cont_loc_t [NUM_CONT-1:0] cont_loc;

  for (genvar c = 0; c < NUM_CONT; c++) begin : g_cont
    mi_prs_pick #(
        .BYTES(WORD_BYTES),
        .ALIGN(2)
    ) u_pick (
        .i_window(window_addr_r),
        .i_offset(HOFF_W'(cont_addr_r[c])),
        .o_data  (cont_raw[c])
    );

    // Mask bit 3 keeps the first byte
    always_comb begin
      for (int k = 0; k < WORD_BYTES; k++) begin
        cont_value[c][k*8+:8] = (cont_ok_r[c] && cont_mask_r[c][k]) ? cont_raw[c][k*8+:8] : 8'h00;
      end
      cont_loc[c].valid     = cont_ok_r[c];
      cont_loc[c].offset    = cont_ok_r[c] ? cont_addr_r[c] : '0;
      cont_loc[c].byte_mask = cont_ok_r[c] ? cont_mask_r[c] : '0;
    end
  end

  // Shim and telemetry header words, read together at the block's offset
  typedef struct packed {
    logic [31:0] shim;
    logic [31:0] tel0;
    logic [31:0] tel1;
  } block_t;

  block_t block_raw;

  mi_prs_pick #(
      .BYTES(SHIM_BYTES + TEL_BYTES),
      .ALIGN(2)
  ) u_pick_block (
      .i_window(window_addr_r),
      .i_offset(HOFF_W'(result_addr_r.shim_offset)),
      .o_data  (block_raw)
  );

  // Header-path length
  logic [        15:0] ip_len_field;
  logic [IP_LEN_W-1:0] ip_frame_len;
  logic [   LEN_W-1:0] frame_len;
  logic                len_from_ip;
  logic                len_unknown;

  mi_prs_pick #(
      .BYTES(2),
      .ALIGN(2)
  ) u_pick_ip_len (
      .i_window(window_addr_r),
      .i_offset(ip_len_addr_r),
      .o_data  (ip_len_field)
  );

  // A length field that points past 16,383 bytes saturates, so an MTU check
  // still sees an oversized frame.
  assign ip_frame_len = IP_LEN_W'(ip_base_r) + IP_LEN_W'(ip_len_field);

  always_comb begin
    frame_len   = '0;
    len_from_ip = 1'b0;
    len_unknown = 1'b0;
    if (info_addr_r.len_final) begin
      frame_len = info_addr_r.rx_len;
    end else if (result_addr_r.ip_found) begin
      frame_len   = (ip_frame_len > IP_LEN_W'(LEN_MAX)) ? LEN_MAX : LEN_W'(ip_frame_len);
      len_from_ip = 1'b1;
    end else begin
      len_unknown = 1'b1;
    end
  end

  // ===========================================================================
  // Output slot
  // ===========================================================================
  hp_slot_t slot_nxt;
  hp_slot_t slot_r;
  hp_side_t side_r;
  block_t   block;

  assign block = result_addr_r.shim_found ? block_raw : '0;

  // Slots that are not frames carry their maintenance request in the window
  // and hand it on in the body.
  always_comb begin
    slot_nxt = '0;
    if (kind_addr_r == SLOT_FRAME) begin
      slot_nxt.body.hv[NUM_CONT-1:0] = cont_value;
    end else begin
      slot_nxt.body.maint.req = maint_t'(window_addr_r[MAINT_W-1:0]);
    end
    slot_nxt.meta.sb = info_addr_r.sb;
    slot_nxt.meta.frame_len = frame_len;
    slot_nxt.meta.len_from_ip = len_from_ip;
    slot_nxt.meta.len_unknown = len_unknown;
    slot_nxt.meta.rx = info_addr_r.rx;
    slot_nxt.meta.prs.shim_found = result_addr_r.shim_found;
    slot_nxt.meta.prs.truncated = result_addr_r.truncated;
    slot_nxt.meta.prs.parse_err = result_addr_r.parse_err;
    slot_nxt.meta.prs.final_state = result_addr_r.final_state;
    slot_nxt.meta.hdr = result_addr_r.hdr;
    slot_nxt.meta.shim_off = result_addr_r.shim_found ? result_addr_r.shim_offset : '0;
    slot_nxt.meta.shim = block.shim;
    slot_nxt.meta.tel0 = block.tel0;
    slot_nxt.meta.tel1 = block.tel1;
    slot_nxt.meta.bank = info_addr_r.bank;
    slot_nxt.meta.tag = info_addr_r.tag;
    slot_nxt.ctrl.sink = (kind_addr_r == SLOT_FRAME) &&
        i_sink_ports[info_addr_r.sb.eg_port[LPORT_W-1:0]];
  end

  always_ff @(posedge i_clk) begin
    slot_r     <= slot_nxt;
    side_r.loc <= cont_loc;
    side_r.tag <= info_addr_r.tag;
  end

  always_comb begin
    o_slot      = slot_r;
    o_slot.kind = kind_out_r;
  end

  assign o_side = side_r;

  logic unused_kind;
  assign unused_kind = ^slot_r.kind;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  for (genvar c = 0; c < NUM_CONT; c++) begin : g_cont_check
    a_cont_in_window :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        cont_ok_r[c] |-> 32'(cont_addr_r[c]) + WORD_BYTES <= WIN_BYTES)
    else $error("mi_prs_extract: container %0d at %0d runs past the window", c, cont_addr_r[c]);
  end

  a_single_outcome :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      kind_close_r == SLOT_FRAME |-> !(result_close_r.truncated && result_close_r.parse_err))
  else $error("mi_prs_extract: frame both truncated and parse-errored");

  a_block_even :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      kind_addr_r == SLOT_FRAME && result_addr_r.shim_found |-> !result_addr_r.shim_offset[0])
  else $error("mi_prs_extract: telemetry block at odd offset %0d", result_addr_r.shim_offset);

endmodule
