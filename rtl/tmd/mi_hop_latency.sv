// =============================================================================
// mi_hop_latency.sv : saturated hop latency from egress and ingress time
// =============================================================================

module mi_hop_latency
  import mi_pkg::*;
#(
    localparam int LAT_W = 32
) (
    input  logic [ TS_W-1:0] i_egress_time,
    input  logic [ TS_W-1:0] i_ig_ts,
    output logic [LAT_W-1:0] o_latency,
    output logic [  LAT_W:0] o_latency_wide
);

  logic [TS_W-1:0] difference;
  logic            above_32;

  // Modulo 2^48 difference
  assign difference     = i_egress_time - i_ig_ts;
  assign above_32       = |difference[TS_W-1:LAT_W];

  // Saturated to 2^32 - 1, and to 2^32 for 33-bit thresholds
  assign o_latency      = above_32 ? '1 : difference[LAT_W-1:0];
  assign o_latency_wide = above_32 ? {1'b1, {LAT_W{1'b0}}} : {1'b0, difference[LAT_W-1:0]};

  // ===========================================================================
  // Assertions
  // ===========================================================================
  // The block has no state, so the check holds in reset as well
  always_comb begin
    a_wide_agrees :
    assert (o_latency_wide[LAT_W-1:0] == (above_32 ? '0 : o_latency))
    else $error("mi_hop_latency: wide latency disagrees with the 32-bit latency");
  end

endmodule
