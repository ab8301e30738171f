// =============================================================================
// mi_dep_csum_tree.sv : masked ones' complement sum of the window deltas
// =============================================================================

module mi_dep_csum_tree
  import mi_dep_pkg::*;
#(
    parameter int EXTRA = 2
) (
    input  logic                                 i_clk,
    input  halves_t                              i_delta,
    input  logic    [WIN_HALVES-1:0]             i_mask,
    input  logic    [     EXTRA-1:0][HALF_W-1:0] i_extra,
    input  logic    [WIN_HALVES-1:0]             i_changed,
    input  logic    [WIN_HALVES-1:0]             i_change_mask,
    output logic    [    HALF_W-1:0]             o_sum,
    output logic    [    HALF_W-1:0]             o_carry,
    output logic                                 o_changed
);

  localparam int TERMS = WIN_HALVES + EXTRA;

  logic [ TERMS-1:0][HALF_W-1:0] terms;
  logic [HALF_W-1:0]             sum;
  logic [HALF_W-1:0]             carry;

  always_comb begin
    for (int q = 0; q < WIN_HALVES; q++) begin
      terms[q] = i_mask[q] ? i_delta[q] : '0;
    end
    for (int e = 0; e < EXTRA; e++) begin
      terms[WIN_HALVES+e] = i_extra[e];
    end
  end

  mi_csa #(
      .TERMS(TERMS)
  ) u_csa (
      .i_terms(terms),
      .o_sum  (sum),
      .o_carry(carry)
  );

  always_ff @(posedge i_clk) begin
    o_sum <= sum;
    o_carry <= carry;
    o_changed <= |(i_changed & i_change_mask);
  end

endmodule
