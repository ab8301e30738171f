// =============================================================================
// mi_tmd_avg_step.sv : one step of an exponential moving average
// =============================================================================

module mi_tmd_avg_step
  import mi_tmd_pkg::*;
#(
    parameter int WIDTH = 32
) (
    input  logic [WIDTH-1:0] i_average,
    input  logic [WIDTH-1:0] i_sample,
    input  logic [  K_W-1:0] i_k,
    output logic [WIDTH-1:0] o_average
);

  // The step avg + ((sample - avg) >>> k) is computed as
  // avg - (avg >> k) + (sample >> k) - (sample_low < avg_low), with the low
  // parts being the k bits shifted out. The two forms are equal for every
  // input, and this one needs one carry-save row and one carry chain instead
  // of two chained adders, which keeps the one-cycle update loop short.

  // ===========================================================================
  // Split at bit k
  // ===========================================================================
  logic [WIDTH-1:0] low_mask;
  logic [WIDTH-1:0] average_high;
  logic [WIDTH-1:0] sample_high;
  logic             borrow;

  assign low_mask     = ~({WIDTH{1'b1}} << i_k);
  assign average_high = i_average >> i_k;
  assign sample_high  = i_sample >> i_k;
  assign borrow       = (i_sample & low_mask) < (i_average & low_mask);

  // ===========================================================================
  // Carry-save row and final add
  // ===========================================================================
  logic [WIDTH-1:0] term_negated;
  logic [WIDTH-1:0] save_sum;
  logic [WIDTH-1:0] save_carry;

  assign term_negated = ~average_high;
  assign save_sum = i_average ^ term_negated ^ sample_high;
  assign save_carry   = ((i_average & term_negated) | (i_average & sample_high) |
                         (term_negated & sample_high)) << 1;

  // Carry in is the +1 of the negation less the borrow
  assign o_average = save_sum + save_carry + WIDTH'(!borrow);

  // ===========================================================================
  // Assertions
  // ===========================================================================
  // The new average lies between the old average and the sample. The step
  // has no state, so the check holds in reset as well.
  always_comb begin
    if (i_sample >= i_average) begin
      a_step_up :
      assert (o_average >= i_average && o_average <= i_sample)
      else $error("mi_tmd_avg_step: average step left [average, sample]");
    end else begin
      a_step_down :
      assert (o_average >= i_sample && o_average <= i_average)
      else $error("mi_tmd_avg_step: average step left [sample, average]");
    end
  end

endmodule
