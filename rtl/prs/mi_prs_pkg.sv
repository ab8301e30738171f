// =============================================================================
// mi_prs_pkg.sv : parser internal types
// =============================================================================

package mi_prs_pkg;

  import mi_pkg::*;

  // ===========================================================================
  // Widths
  // ===========================================================================
  localparam int HOFF_W = WIN_OFF_W + 1;
  localparam int HEND_W = 17;
  localparam int HLEN_W = 16;
  localparam int DSCP_W = 6;
  localparam int DSCP_RAW_W = 10;
  localparam int SHIM_PORT_W = 16;
  localparam int PG_IDX_W = $clog2(PG_ENTRIES);
  localparam int CMAP_IDX_W = $clog2(NUM_CONT);
  localparam int EXTRA_STAGES = PRS_LAT - 2 * PRS_STEPS - 3;

  // ===========================================================================
  // Parse bank registers
  // ===========================================================================
  // Byte offsets within a bank. The bank bit sits above them and the region
  // of both banks above that.
  localparam int BANK_OFF_W = $clog2(RB_PRS_SZ);
  localparam int BANK_REGION_LSB = BANK_OFF_W + 1;
  localparam int BANK_REGION_W = RB_ADDR_W - BANK_REGION_LSB;
  localparam logic [BANK_REGION_W-1:0] BANK_REGION = RB_PRS_BANK[RB_ADDR_W-1:BANK_REGION_LSB];
  localparam int REG_WORD_LSB = 2;

  localparam int PG_ENTRY_BYTES = 32;
  localparam int PG_ENTRY_LSB = $clog2(PG_ENTRY_BYTES);
  localparam int PG_REG_W = PG_ENTRY_LSB - REG_WORD_LSB;
  localparam int OFF_CMAP = 'h800;
  localparam int OFF_INIT = 'h900;
  localparam int OFF_SHIM_PORT = 'h904;
  localparam int OFF_SHIM_DSCP = 'h908;

  // Registers of a graph entry, by word
  typedef enum logic [PG_REG_W-1:0] {
    PGR_KEY   = 3'd0,
    PGR_KEYX  = 3'd1,
    PGR_MASK  = 3'd2,
    PGR_MASKX = 3'd3,
    PGR_NEXT  = 3'd4,
    PGR_LEN   = 3'd5
  } pg_reg_e;

  // PG_KEYX and PG_MASKX
  localparam int KEYX_STATE_LSB = 0;
  localparam int KEYX_PORT_BIT = 8;
  localparam int KEYX_DSCP_BIT = 9;
  localparam int KEYX_VALID_BIT = 31;

  // PG_NEXT, whose first three fields PRS_INIT shares
  localparam int NEXT_STATE_LSB = 0;
  localparam int NEXT_KEY_OFF_LSB = 8;
  localparam int NEXT_LEN_OFF_LSB = 16;
  localparam int NEXT_INST_LSB = 24;
  localparam int NEXT_CLASS_LSB = 28;

  // PG_LEN
  localparam int LEN_BASE_LSB = 0;
  localparam int LEN_MASK_LSB = 8;
  localparam int LEN_SHIFT_LSB = 16;
  localparam int LEN_SCALE_LSB = 20;

  // CMAP
  localparam int CMAP_MASK_LSB = 0;
  localparam int CMAP_WORD_LSB = 4;
  localparam int CMAP_INST_LSB = 10;
  localparam int CMAP_VALID_BIT = 31;

  // PRS_SHIM_PORT and PRS_SHIM_DSCP
  localparam int SHIM_PORT_LSB = 0;
  localparam int DSCP_VALUE_LSB = 0;
  localparam int DSCP_MASK_LSB = 8;

  // ===========================================================================
  // Parse bank as the datapath reads it
  // ===========================================================================
  typedef struct packed {
    logic [PG_STATE_W-1:0] state;
    logic [PG_OFF_W-1:0]   key_off;
    logic [PG_OFF_W-1:0]   len_off;
  } prs_init_t;

  typedef struct packed {
    logic [DSCP_W-1:0] value;
    logic [DSCP_W-1:0] mask;
  } prs_dscp_t;

  typedef struct packed {
    pg_entry_t [PG_ENTRIES-1:0] graph;
    cmap_entry_t [NUM_CONT-1:0] cmap;
    prs_init_t                  init;
    logic [SHIM_PORT_W-1:0]     shim_port;
    prs_dscp_t                  dscp;
  } prs_bank_t;

  // Winning entry of a step
  typedef struct packed {
    logic [PG_IDX_W-1:0] index;
    pg_action_t          action;
  } prs_action_t;

  // ===========================================================================
  // Register reads and writes
  // ===========================================================================
  // A write sets every field of its register, so a register reads back as
  // the written word under the mask of its fields. PG_KEYX and PG_MASKX
  // share the layout of the key fields beside the lookahead.
  function automatic pg_key_t keyx_write(input pg_key_t key, input logic [31:0] data);
    pg_key_t written;
    written            = key;
    written.state      = data[KEYX_STATE_LSB+:PG_STATE_W];
    written.port_match = data[KEYX_PORT_BIT];
    written.dscp_match = data[KEYX_DSCP_BIT];
    return written;
  endfunction

  function automatic logic [31:0] keyx_read(input logic [PG_STATE_W-1:0] state,
                                            input logic port_match, input logic dscp_match);
    logic [31:0] data;
    data                             = '0;
    data[KEYX_STATE_LSB+:PG_STATE_W] = state;
    data[KEYX_PORT_BIT]              = port_match;
    data[KEYX_DSCP_BIT]              = dscp_match;
    return data;
  endfunction

  function automatic pg_entry_t pg_write(input pg_entry_t entry, input pg_reg_e register,
                                         input logic [31:0] data);
    pg_entry_t written;
    written = entry;
    case (register)
      PGR_KEY:   written.value.lookahead = data;
      PGR_KEYX: begin
        written.valid = data[KEYX_VALID_BIT];
        written.value = keyx_write(entry.value, data);
      end
      PGR_MASK:  written.mask.lookahead = data;
      PGR_MASKX: written.mask = keyx_write(entry.mask, data);
      PGR_NEXT: begin
        written.action.next_state   = data[NEXT_STATE_LSB+:PG_STATE_W];
        written.action.next_key_off = data[NEXT_KEY_OFF_LSB+:PG_OFF_W];
        written.action.next_len_off = data[NEXT_LEN_OFF_LSB+:PG_OFF_W];
        written.action.inst         = data[NEXT_INST_LSB+:INST_W];
        written.action.hclass       = hdr_class_e'(data[NEXT_CLASS_LSB+:$bits(hdr_class_e)]);
      end
      PGR_LEN: begin
        written.action.len_base  = data[LEN_BASE_LSB+:PG_LEN_BYTE_W];
        written.action.len_mask  = data[LEN_MASK_LSB+:PG_LEN_BYTE_W];
        written.action.len_shift = data[LEN_SHIFT_LSB+:PG_LEN_SHIFT_W];
        written.action.len_scale = data[LEN_SCALE_LSB+:PG_LEN_SCALE_W];
      end
      default:   ;
    endcase
    return written;
  endfunction

  function automatic logic [31:0] pg_read(input pg_entry_t entry, input pg_reg_e register);
    logic [31:0] data;
    data = '0;
    case (register)
      PGR_KEY:   data = entry.value.lookahead;
      PGR_KEYX: begin
        data = keyx_read(entry.value.state, entry.value.port_match, entry.value.dscp_match);
        data[KEYX_VALID_BIT] = entry.valid;
      end
      PGR_MASK:  data = entry.mask.lookahead;
      PGR_MASKX: data = keyx_read(entry.mask.state, entry.mask.port_match, entry.mask.dscp_match);
      PGR_NEXT: begin
        data[NEXT_STATE_LSB+:PG_STATE_W]         = entry.action.next_state;
        data[NEXT_KEY_OFF_LSB+:PG_OFF_W]         = entry.action.next_key_off;
        data[NEXT_LEN_OFF_LSB+:PG_OFF_W]         = entry.action.next_len_off;
        data[NEXT_INST_LSB+:INST_W]              = entry.action.inst;
        data[NEXT_CLASS_LSB+:$bits(hdr_class_e)] = entry.action.hclass;
      end
      PGR_LEN: begin
        data[LEN_BASE_LSB+:PG_LEN_BYTE_W]   = entry.action.len_base;
        data[LEN_MASK_LSB+:PG_LEN_BYTE_W]   = entry.action.len_mask;
        data[LEN_SHIFT_LSB+:PG_LEN_SHIFT_W] = entry.action.len_shift;
        data[LEN_SCALE_LSB+:PG_LEN_SCALE_W] = entry.action.len_scale;
      end
      default:   ;
    endcase
    return data;
  endfunction

  function automatic cmap_entry_t cmap_write(input logic [31:0] data);
    cmap_entry_t written;
    written.valid     = data[CMAP_VALID_BIT];
    written.inst      = data[CMAP_INST_LSB+:INST_W];
    written.word      = data[CMAP_WORD_LSB+:CMAP_WORD_W];
    written.byte_mask = data[CMAP_MASK_LSB+:CONT_BYTES];
    return written;
  endfunction

  function automatic logic [31:0] cmap_read(input cmap_entry_t entry);
    logic [31:0] data;
    data                             = '0;
    data[CMAP_VALID_BIT]             = entry.valid;
    data[CMAP_INST_LSB+:INST_W]      = entry.inst;
    data[CMAP_WORD_LSB+:CMAP_WORD_W] = entry.word;
    data[CMAP_MASK_LSB+:CONT_BYTES]  = entry.byte_mask;
    return data;
  endfunction

  function automatic logic [31:0] init_read(input prs_init_t init);
    logic [31:0] data;
    data                             = '0;
    data[NEXT_STATE_LSB+:PG_STATE_W] = init.state;
    data[NEXT_KEY_OFF_LSB+:PG_OFF_W] = init.key_off;
    data[NEXT_LEN_OFF_LSB+:PG_OFF_W] = init.len_off;
    return data;
  endfunction

  function automatic logic [31:0] dscp_read(input prs_dscp_t dscp);
    logic [31:0] data;
    data                         = '0;
    data[DSCP_VALUE_LSB+:DSCP_W] = dscp.value;
    data[DSCP_MASK_LSB+:DSCP_W]  = dscp.mask;
    return data;
  endfunction

  // ===========================================================================
  // Frame fields travelling beside the window
  // ===========================================================================
  typedef struct packed {
    sideband_t        sb;
    logic [LEN_W-1:0] rx_len;
    logic             len_final;
    rx_flags_t        rx;
    logic             bank;
    logic [TAG_W-1:0] tag;
  } prs_info_t;

  // ===========================================================================
  // Walk state between steps
  // ===========================================================================
  // Walk outcome, kept for extraction. The shim offset is that of the
  // telemetry block once shim_found is set, and before that the offset of
  // a shim that was the last header recorded.
  typedef struct packed {
    logic                     truncated;
    logic                     parse_err;
    logic [PG_STATE_W-1:0]    final_state;
    hdr_inst_t [NUM_INST-1:0] hdr;
    logic                     ip_found;
    logic                     ip_v6;
    logic [WIN_OFF_W-1:0]     ip_offset;
    logic                     shim_found;
    logic [WIN_OFF_W-1:0]     shim_offset;
  } prs_result_t;

  // A step leaves its header's offset, its length as base and shifted field,
  // and the rec_* fields. The next step adds the length and runs the end
  // checks, so no adder sits behind the match.
  typedef struct packed {
    prs_result_t              result;
    logic [PG_STATE_W-1:0]    state;
    logic [HOFF_W-1:0]        offset;
    logic [PG_LEN_BYTE_W-1:0] len_base;
    logic [HLEN_W-1:0]        len_field;
    logic [PG_OFF_W-1:0]      key_off;
    logic [PG_OFF_W-1:0]      len_off;
    logic                     rec_valid;
    logic [INST_W-1:0]        rec_inst;
    hdr_class_e               rec_class;
    logic [DSCP_RAW_W-1:0]    rec_dscp;
    logic                     dscp_valid;
    logic [DSCP_W-1:0]        dscp;
    logic                     tel_expect;
  } prs_ctx_t;

  typedef struct packed {
    logic     active;
    prs_ctx_t ctx;
  } prs_walk_t;

  // ===========================================================================
  // End checks and recording of the pending header
  // ===========================================================================
  // End of the previous header, which is where this step's header starts
  function automatic logic [HEND_W-1:0] prs_header_end(input logic [HOFF_W-1:0] offset,
                                                       input logic [PG_LEN_BYTE_W-1:0] len_base,
                                                       input logic [HLEN_W-1:0] len_field);
    return HEND_W'(offset) + HEND_W'(len_base) + HEND_W'(len_field);
  endfunction

  // Stops the walk when the pending header runs past the frame or the
  // window, or has an odd length, and otherwise records it. A walk that
  // goes on notes the state it reached.
  function automatic prs_walk_t prs_close(input logic len_final, input logic [LEN_W-1:0] rx_len,
                                          input logic active, input prs_ctx_t ctx_in);
    prs_walk_t                 walk;
    logic      [   HEND_W-1:0] hdr_end;
    logic                      past_frame;
    logic                      past_window;
    logic                      odd;
    logic      [   DSCP_W-1:0] dscp_v4;
    logic      [   DSCP_W-1:0] dscp_v6;
    logic                      is_ip;
    logic                      tel_follows;
    logic      [WIN_OFF_W-1:0] offset;

    walk.active = active;
    walk.ctx = ctx_in;
    hdr_end = prs_header_end(ctx_in.offset, ctx_in.len_base, ctx_in.len_field);
    offset = ctx_in.offset[WIN_OFF_W-1:0];
    past_frame = len_final && (hdr_end > HEND_W'(rx_len));
    past_window = hdr_end > HEND_W'(WIN_BYTES);
    odd = ctx_in.len_base[0] ^ ctx_in.len_field[0];
    dscp_v4 = ctx_in.rec_dscp[5:0];
    dscp_v6 = {ctx_in.rec_dscp[9:6], ctx_in.rec_dscp[5:4]};
    is_ip = (ctx_in.rec_class == HC_IPV4) || (ctx_in.rec_class == HC_IPV6);
    tel_follows = ctx_in.tel_expect && (ctx_in.rec_class == HC_TEL) &&
        (ctx_in.offset == HOFF_W'(ctx_in.result.shim_offset) + HOFF_W'(SHIM_BYTES));

    if (active && ctx_in.rec_valid) begin
      if (past_frame) begin
        walk.ctx.result.truncated = 1'b1;
        walk.active               = 1'b0;
      end else if (past_window || odd) begin
        walk.ctx.result.parse_err = 1'b1;
        walk.active               = 1'b0;
      end else begin
        // Instance table
        walk.ctx.result.hdr[ctx_in.rec_inst].valid  = 1'b1;
        walk.ctx.result.hdr[ctx_in.rec_inst].hclass = ctx_in.rec_class;
        walk.ctx.result.hdr[ctx_in.rec_inst].offset = offset;

        // Latest and outer IP header
        if (is_ip) begin
          walk.ctx.dscp_valid = 1'b1;
          walk.ctx.dscp       = (ctx_in.rec_class == HC_IPV6) ? dscp_v6 : dscp_v4;
          if (!ctx_in.result.ip_found) begin
            walk.ctx.result.ip_found  = 1'b1;
            walk.ctx.result.ip_v6     = (ctx_in.rec_class == HC_IPV6);
            walk.ctx.result.ip_offset = offset;
          end
        end

        // Telemetry block, the first shim with the telemetry header as the
        // next header recorded, 4 bytes behind it
        if (!ctx_in.result.shim_found) begin
          walk.ctx.result.shim_found = tel_follows;
          walk.ctx.tel_expect        = (ctx_in.rec_class == HC_SHIM);
          if (ctx_in.rec_class == HC_SHIM) begin
            walk.ctx.result.shim_offset = offset;
          end
        end
      end
    end
    walk.ctx.rec_valid = 1'b0;

    if (walk.active) begin
      walk.ctx.result.final_state = walk.ctx.state;
    end
    return walk;
  endfunction

endpackage
