// =============================================================================
// mi_prs_pick.sv : byte field select from the header window
// =============================================================================

module mi_prs_pick
  import mi_pkg::*;
  import mi_prs_pkg::*;
#(
    parameter  int BYTES   = 4,
    parameter  int ALIGN   = 1,
    localparam int FIELD_W = BYTES * 8,
    localparam int ALIGN_W = $clog2(ALIGN),
    localparam int LEVELS  = WIN_OFF_W - ALIGN_W
) (
    input  logic [  WIN_W-1:0] i_window,
    input  logic [ HOFF_W-1:0] i_offset,
    output logic [FIELD_W-1:0] o_data
);

  // Width after the level that resolves offset bit b is 2^b + BYTES - ALIGN
  // bytes, so the coarse levels come first and each one halves the vector.
  // This costs about half of a flat multiplexer per output bit.
  localparam int PAD_BYTES = BYTES - ALIGN;

  if (ALIGN != 1 && ALIGN != 2) begin : g_align_check
    $error("mi_prs_pick: ALIGN must be 1 or 2");
  end

  // ===========================================================================
  // Shift levels, coarse first
  // ===========================================================================
  for (genvar l = 0; l <= LEVELS; l++) begin : g_level
    localparam int BIT = WIN_OFF_W - l;
    localparam int LEVEL_W = ((1 << BIT) + PAD_BYTES) * 8;

    logic [LEVEL_W-1:0] data;

    if (l == 0 && PAD_BYTES > 0) begin : g_pad
      assign data = {{(PAD_BYTES * 8) {1'b0}}, i_window};
    end else if (l == 0) begin : g_no_pad
      assign data = i_window;
    end else begin : g_shift
      localparam int SHIFT_W = (1 << BIT) * 8;
      assign data = i_offset[BIT] ? g_level[l-1].data[SHIFT_W+:LEVEL_W] : g_level[l-1].data[LEVEL_W-1:0];
    end
  end

  if (ALIGN > 1) begin : g_unused_low
    logic unused_low;
    assign unused_low = ^i_offset[ALIGN_W-1:0];
  end

  // ===========================================================================
  // Byte order
  // ===========================================================================
  // Window byte 0 sits in bits 7:0, and the first byte leaves in the top bits.
  always_comb begin
    for (int k = 0; k < BYTES; k++) begin
      o_data[(BYTES-1-k)*8+:8] = i_offset[WIN_OFF_W] ? 8'h00 : g_level[LEVELS].data[k*8+:8];
    end
  end

endmodule
