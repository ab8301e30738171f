// =============================================================================
// mi_fifo_sliced.sv : wide FIFO as bit slices of mi_fifo_dw
// =============================================================================

module mi_fifo_sliced #(
    parameter  int DEPTH  = 16,
    parameter  int WIDTH  = 64,
    parameter  int SLICES = 2,
    localparam int USED_W = $clog2(DEPTH + 1)
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_push_valid,
    output logic              o_push_ready,
    input  logic [ WIDTH-1:0] i_push_data,
    output logic              o_pop_valid,
    input  logic              i_pop_ready,
    output logic [ WIDTH-1:0] o_pop_data,
    output logic [USED_W-1:0] o_used
);

  localparam int SLICE_W = (WIDTH + SLICES - 1) / SLICES;

  if (SLICES < 1 || (SLICES - 1) * SLICE_W >= WIDTH) begin : g_slice_check
    $error("mi_fifo_sliced: SLICES must leave every slice at least one bit");
  end

  // ===========================================================================
  // Slices
  // ===========================================================================
  // Every slice sees the same push and pop, and its control depends on them
  // only, so all slices hold the same state and slice 0 gives the handshake.
  logic [SLICES-1:0]             push_ready;
  logic [SLICES-1:0]             pop_valid;
  logic [SLICES-1:0][USED_W-1:0] used;

  for (genvar s = 0; s < SLICES; s++) begin : g_slice
    localparam int LOW = s * SLICE_W;
    localparam int HIGH = (LOW + SLICE_W > WIDTH) ? WIDTH : LOW + SLICE_W;

    mi_fifo_dw #(
        .DEPTH(DEPTH),
        .WIDTH(HIGH - LOW)
    ) u_fifo (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_push_valid(i_push_valid),
        .o_push_ready(push_ready[s]),
        .i_push_data (i_push_data[HIGH-1:LOW]),
        .o_pop_valid (pop_valid[s]),
        .i_pop_ready (i_pop_ready),
        .o_pop_data  (o_pop_data[HIGH-1:LOW]),
        .o_used      (used[s])
    );
  end

  assign o_push_ready = push_ready[0];
  assign o_pop_valid  = pop_valid[0];
  assign o_used       = used[0];

  // ===========================================================================
  // Assertions
  // ===========================================================================
  a_slices_agree :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      push_ready == {SLICES{push_ready[0]}} && pop_valid == {SLICES{pop_valid[0]}} &&
      used == {SLICES{used[0]}})
  else $error("mi_fifo_sliced: slices out of step");

endmodule
