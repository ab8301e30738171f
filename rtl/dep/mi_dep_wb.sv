// =============================================================================
// mi_dep_wb.sv : container write-back and telemetry field edits
// =============================================================================

module mi_dep_wb
  import mi_pkg::*;
  import mi_dep_pkg::*;
(
    input  logic                                   i_clk,
    input  logic                                   i_rst_n,
    // Stage 0: entry
    input  logic      [  NUM_CONT-1:0][CONT_W-1:0] i_hv,
    input  logic      [  NUM_CONT-1:0]             i_write,
    input  cont_loc_t [  NUM_CONT-1:0]             i_loc,
    // Stage 1: received window and field edits
    input  window_t                                i_window,
    input  logic                                   i_restore_en,
    input  logic      [HALF_IDX_W-1:0]             i_restore_half,
    input  logic      [    HALF_W-1:0]             i_restore_mask,
    input  logic      [    HALF_W-1:0]             i_restore_value,
    input  logic                                   i_tel_edit,
    input  logic      [HALF_IDX_W-1:0]             i_shim_half,
    input  logic      [          31:0]             i_shim_new,
    input  logic      [          31:0]             i_tel0_new,
    input  logic      [WIN_HALVES-1:0]             i_len_add,
    input  logic      [    HALF_W-1:0]             i_len_delta,
    // Stage 2: edited window
    output window_t                                o_window
);

  localparam int CONT_IDX = $clog2(NUM_CONT);
  // Shim word and telemetry header word 0
  localparam int TEL_HALVES = 2 * 32 / HALF_W;
  localparam int TEL_HALF_W = $clog2(TEL_HALVES);

  // Highest set bit, as a balanced tree
  function automatic logic [CONT_IDX-1:0] highest(input logic [NUM_CONT-1:0] vector);
    logic [CONT_IDX-1:0] index;
    logic [NUM_CONT-1:0] rest;
    logic [NUM_CONT-1:0] upper;
    logic [NUM_CONT-1:0] low_mask;
    rest  = vector;
    index = '0;
    for (int level = CONT_IDX - 1; level >= 0; level--) begin
      low_mask = {NUM_CONT{1'b1}} >> (NUM_CONT - (1 << level));
      upper    = (rest >> (1 << level)) & low_mask;
      if (upper != '0) begin
        index[level] = 1'b1;
        rest         = upper;
      end else begin
        rest = rest & low_mask;
      end
    end
    return index;
  endfunction

  // ===========================================================================
  // Stage 0: winning container per byte
  // ===========================================================================
  // Container offsets are even, so a container covers the halfword at its
  // offset (bytes 0 and 1) and the next one (bytes 2 and 3).
  logic [WIN_HALVES-1:0][NUM_CONT-1:0] starts;
  logic [CONT_BYTES-1:0][NUM_CONT-1:0] lane_on;
  logic [ WIN_BYTES-1:0]               sel_found;
  logic [ WIN_BYTES-1:0][WB_SEL_W-1:0] sel;

  for (genvar c = 0; c < NUM_CONT; c++) begin : g_cont
    for (genvar q = 0; q < WIN_HALVES; q++) begin : g_half
      assign starts[q][c] = i_write[c] && (i_loc[c].offset[WIN_OFF_W-1:1] == HALF_IDX_W'(q));
    end
    for (genvar lane = 0; lane < CONT_BYTES; lane++) begin : g_lane
      assign lane_on[lane][c] = i_loc[c].byte_mask[CONT_BYTES-1-lane];
    end
  end

  for (genvar p = 0; p < WIN_BYTES; p++) begin : g_byte
    logic [NUM_CONT-1:0] first_half;
    logic [NUM_CONT-1:0] second_half;
    logic [CONT_IDX-1:0] winner;

    assign first_half   = starts[p/2] & lane_on[p%2];
    assign second_half  = (p >= 2) ? starts[p/2-1] & lane_on[2+p%2] : '0;
    assign winner       = highest(first_half | second_half);
    assign sel_found[p] = |(first_half | second_half);
    assign sel[p]       = {winner, second_half[winner]};
  end

  // ===========================================================================
  // Stage 0 to 1 registers
  // ===========================================================================
  logic [ NUM_CONT-1:0][  CONT_W-1:0] hv_r;
  logic [WIN_BYTES-1:0]               sel_found_r;
  logic [WIN_BYTES-1:0][WB_SEL_W-1:0] sel_r;

  always_ff @(posedge i_clk) begin
    hv_r        <= i_hv;
    sel_found_r <= sel_found;
    sel_r       <= sel;
  end

  // ===========================================================================
  // Stage 1: write-back, carrier field, shim and header words, lengths
  // ===========================================================================
  window_t written;
  halves_t halves;
  halves_t edited;
  logic [TEL_HALVES-1:0][HALF_W-1:0] tel_halves;

  always_comb begin
    for (int p = 0; p < WIN_BYTES; p++) begin
      logic [CONT_IDX-1:0] cont;
      logic [$clog2(CONT_BYTES)-1:0] lane;
      cont = sel_r[p][WB_SEL_W-1:1];
      lane = {sel_r[p][0], 1'(p % 2)};
      written[p] = sel_found_r[p] ? hv_r[cont][8*(CONT_BYTES-1-32'(lane))+:8] : i_window[p];
    end
  end

  assign halves     = to_halves(written);
  assign tel_halves = {i_shim_new, i_tel0_new};

  always_comb begin
    for (int q = 0; q < WIN_HALVES; q++) begin
      logic [HALF_IDX_W-1:0] distance;
      distance  = HALF_IDX_W'(q) - i_shim_half;
      edited[q] = halves[q];
      if (i_restore_en && HALF_IDX_W'(q) == i_restore_half) begin
        edited[q] = (edited[q] & ~i_restore_mask) | (i_restore_value & i_restore_mask);
      end
      if (i_tel_edit && HALF_IDX_W'(q) >= i_shim_half && distance < HALF_IDX_W'(TEL_HALVES)) begin
        edited[q] = tel_halves[TEL_HALF_W'(TEL_HALVES-1)-distance[TEL_HALF_W-1:0]];
      end
      if (i_len_add[q]) begin
        edited[q] = edited[q] + i_len_delta;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    o_window <= from_halves(edited);
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
  // The halfword layout above relies on even container offsets, which the
  // parser guarantees for every frame it does not mark as a parse error.
  logic [NUM_CONT-1:0] odd_write;

  always_comb begin
    for (int c = 0; c < NUM_CONT; c++) begin
      odd_write[c] = i_write[c] && i_loc[c].offset[0];
    end
  end

  a_even_offsets :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) odd_write == '0)
  else $error("mi_dep_wb: container written at an odd offset");

endmodule
