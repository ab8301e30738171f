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
  localparam int PG_IDX_W = $clog2(PG_ENTRIES);
  localparam int EXTRA_STAGES = PRS_LAT - 2 * PRS_STEPS - 3;

  // ===========================================================================
  // Parse bank as the datapath reads it
  // ===========================================================================
  typedef struct packed {
    logic [PG_STATE_W-1:0] state;
    logic [7:0]            key_off;
    logic [7:0]            len_off;
  } prs_init_t;

  typedef struct packed {
    logic [DSCP_W-1:0] value;
    logic [DSCP_W-1:0] mask;
  } prs_dscp_t;

  typedef struct packed {
    pg_entry_t [PG_ENTRIES-1:0] graph;
    cmap_entry_t [NUM_CONT-1:0] cmap;
    prs_init_t                  init;
    logic [15:0]                shim_port;
    prs_dscp_t                  dscp;
  } prs_bank_t;

  // Fields of the winning entry that a step needs
  typedef struct packed {
    logic [PG_IDX_W-1:0]   index;
    logic [PG_STATE_W-1:0] next_state;
    logic [7:0]            next_key_off;
    logic [7:0]            next_len_off;
    logic [INST_W-1:0]     inst;
    hdr_class_e            hclass;
    logic [7:0]            len_base;
    logic [7:0]            len_mask;
    logic [2:0]            len_shift;
    logic [2:0]            len_scale;
  } prs_action_t;

  // ===========================================================================
  // Frame fields travelling beside the window
  // ===========================================================================
  typedef struct packed {
    sideband_t        sb;
    logic [LEN_W-1:0] rx_len;
    logic             len_final;
    rx_flags_t        rx;
    logic             bank;
    logic [15:0]      tag;
  } prs_info_t;

  // ===========================================================================
  // Walk state between steps
  // ===========================================================================
  // A step leaves its header's offset, its length as base and shifted field,
  // and the rec_* fields. The next step adds the length and runs the end
  // checks, so no adder sits behind the match.
  typedef struct packed {
    logic                     truncated;
    logic                     parse_err;
    logic [PG_STATE_W-1:0]    final_state;
    logic [PG_STATE_W-1:0]    state;
    logic [HOFF_W-1:0]        offset;
    logic [7:0]               len_base;
    logic [HLEN_W-1:0]        len_field;
    logic [7:0]               key_off;
    logic [7:0]               len_off;
    logic                     rec_valid;
    logic [INST_W-1:0]        rec_inst;
    hdr_class_e               rec_class;
    logic [DSCP_RAW_W-1:0]    rec_dscp;
    hdr_inst_t [NUM_INST-1:0] hdr;
    logic                     dscp_valid;
    logic [DSCP_W-1:0]        dscp;
    logic                     ip_found;
    logic                     ip_v6;
    logic [WIN_OFF_W-1:0]     ip_offset;
    logic                     shim_seen;
    logic                     tel_expect;
    logic                     shim_found;
    logic [WIN_OFF_W-1:0]     shim_offset;
    logic [WIN_OFF_W-1:0]     tel_offset;
  } prs_ctx_t;

  typedef struct packed {
    logic     active;
    prs_ctx_t ctx;
  } prs_walk_t;

  // Walk outcome kept for extraction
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
    logic [WIN_OFF_W-1:0]     tel_offset;
  } prs_result_t;

  // ===========================================================================
  // End checks and recording of the pending header
  // ===========================================================================
  // End of the previous header, which is where this step's header starts
  function automatic logic [HEND_W-1:0] prs_header_end(input logic [HOFF_W-1:0] offset,
                                                       input logic [7:0] len_base,
                                                       input logic [HLEN_W-1:0] len_field);
    return HEND_W'(offset) + HEND_W'(len_base) + HEND_W'(len_field);
  endfunction

  // Clears active when the pending header runs past the frame or the window,
  // or has an odd length, and otherwise records it.
  function automatic prs_walk_t prs_resolve(input logic len_final, input logic [LEN_W-1:0] rx_len,
                                            input logic [HEND_W-1:0] hdr_end,
                                            input prs_walk_t walk_in);
    prs_walk_t                 walk;
    logic                      past_frame;
    logic                      past_window;
    logic                      odd;
    logic      [   DSCP_W-1:0] dscp_v4;
    logic      [   DSCP_W-1:0] dscp_v6;
    logic                      is_ip;
    logic      [WIN_OFF_W-1:0] offset;

    walk        = walk_in;
    offset      = walk.ctx.offset[WIN_OFF_W-1:0];
    past_frame  = len_final && (hdr_end > HEND_W'(rx_len));
    past_window = hdr_end > HEND_W'(WIN_BYTES);
    odd         = walk.ctx.len_base[0] ^ walk.ctx.len_field[0];
    dscp_v4     = walk.ctx.rec_dscp[5:0];
    dscp_v6     = {walk.ctx.rec_dscp[9:6], walk.ctx.rec_dscp[5:4]};
    is_ip       = (walk.ctx.rec_class == HC_IPV4) || (walk.ctx.rec_class == HC_IPV6);

    if (walk.active && walk.ctx.rec_valid) begin
      if (past_frame) begin
        walk.ctx.truncated = 1'b1;
        walk.active        = 1'b0;
      end else if (past_window || odd) begin
        walk.ctx.parse_err = 1'b1;
        walk.active        = 1'b0;
      end else begin
        // Instance table
        walk.ctx.hdr[walk.ctx.rec_inst].valid  = 1'b1;
        walk.ctx.hdr[walk.ctx.rec_inst].hclass = walk.ctx.rec_class;
        walk.ctx.hdr[walk.ctx.rec_inst].offset = offset;

        // Latest and outer IP header
        if (is_ip) begin
          walk.ctx.dscp_valid = 1'b1;
          walk.ctx.dscp       = (walk.ctx.rec_class == HC_IPV6) ? dscp_v6 : dscp_v4;
          if (!walk.ctx.ip_found) begin
            walk.ctx.ip_found  = 1'b1;
            walk.ctx.ip_v6     = (walk.ctx.rec_class == HC_IPV6);
            walk.ctx.ip_offset = offset;
          end
        end

        // Telemetry block
        if (walk.ctx.rec_class == HC_SHIM && !walk.ctx.shim_seen) begin
          walk.ctx.shim_seen   = 1'b1;
          walk.ctx.tel_expect  = 1'b1;
          walk.ctx.shim_offset = offset;
        end else if (walk.ctx.tel_expect) begin
          walk.ctx.tel_expect = 1'b0;
          walk.ctx.shim_found = (walk.ctx.rec_class == HC_TEL);
          walk.ctx.tel_offset = offset;
        end
      end
    end
    walk.ctx.rec_valid = 1'b0;
    return walk;
  endfunction

endpackage
