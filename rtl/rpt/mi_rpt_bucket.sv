// =============================================================================
// mi_rpt_bucket.sv : token bucket of one collector
// =============================================================================

module mi_rpt_bucket
  import mi_pkg::*;
  import mi_rpt_pkg::*;
(
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    // Nanoseconds since the previous cycle
    input  logic [    DELTA_W-1:0] i_delta,
    input  logic [     RATE_W-1:0] i_rate,
    input  logic [TOKEN_INT_W-1:0] i_burst,
    // Whole tokens to take, valid from a register of the caller
    input  logic [RPT_BEATS_W-1:0] i_take_tokens,
    input  logic                   i_take,
    output logic [TOKEN_INT_W-1:0] o_tokens
);

  localparam int HALF_W = RATE_W / 2;
  localparam int PART_W = HALF_W + DELTA_W;
  localparam logic [TOKEN_FRAC_W-1:0] NO_FRACTION = '0;

  // ===========================================================================
  // Gain, two cycles
  // ===========================================================================
  // The 32 x 16 product is split into two 16 x 16 products and their sum, so
  // the refill lags the time by two cycles and loses nothing.
  logic [PART_W-1:0] low_part_r;
  logic [PART_W-1:0] high_part_r;
  logic [GAIN_W-1:0] gain_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      low_part_r  <= '0;
      high_part_r <= '0;
      gain_r      <= '0;
    end else begin
      low_part_r  <= i_rate[HALF_W-1:0] * i_delta;
      high_part_r <= i_rate[RATE_W-1:HALF_W] * i_delta;
      gain_r      <= {high_part_r, {HALF_W{1'b0}}} + GAIN_W'(low_part_r);
    end
  end

  // ===========================================================================
  // Bucket
  // ===========================================================================
  // Tokens carry 32 fraction bits. The tokens of a report leave with it, and
  // the level is capped at the burst size after the take, so a report taken
  // from a full bucket loses none of the gain of its cycle. The level with
  // and without the take are summed side by side to keep the loop to one
  // adder, and the take is subtracted from the whole tokens first, off the
  // carry path of the fraction.
  logic               gain_over;
  logic [TOKEN_W-1:0] tokens_less;
  logic [TOKEN_W-1:0] tokens_r;
  logic [  TOKEN_W:0] sum;
  logic [  TOKEN_W:0] sum_less;
  logic               full;
  logic               full_less;
  logic [TOKEN_W-1:0] cap;
  logic [TOKEN_W-1:0] tokens_nxt;

  assign gain_over = (gain_r[GAIN_W-1:TOKEN_W] != '0);
  assign tokens_less = {
    tokens_r[TOKEN_W-1:TOKEN_FRAC_W] - TOKEN_INT_W'(i_take_tokens), tokens_r[TOKEN_FRAC_W-1:0]
  };
  assign sum = {1'b0, tokens_r} + (TOKEN_W + 1)'(gain_r[TOKEN_W-1:0]);
  assign sum_less = {1'b0, tokens_less} + (TOKEN_W + 1)'(gain_r[TOKEN_W-1:0]);
  assign full = gain_over || (sum[TOKEN_W:TOKEN_FRAC_W] >= (TOKEN_INT_W + 1)'(i_burst));
  assign full_less = gain_over || (sum_less[TOKEN_W:TOKEN_FRAC_W] >= (TOKEN_INT_W + 1)'(i_burst));
  assign cap = {i_burst, NO_FRACTION};

  always_comb begin
    if (i_take) begin
      tokens_nxt = full_less ? cap : sum_less[TOKEN_W-1:0];
    end else begin
      tokens_nxt = full ? cap : sum[TOKEN_W-1:0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tokens_r <= '0;
    end else begin
      tokens_r <= tokens_nxt;
    end
  end

  assign o_tokens = tokens_r[TOKEN_W-1:TOKEN_FRAC_W];

  // ===========================================================================
  // Assertions
  // ===========================================================================
  a_take_whole :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_take |-> i_take_tokens != '0 && o_tokens >= TOKEN_INT_W'(i_take_tokens))
  else $error("mi_rpt_bucket: tokens taken from a bucket without them");

  a_capped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $stable(
      i_burst
  ) |-> tokens_r <= {i_burst, NO_FRACTION})
  else $error("mi_rpt_bucket: level above the burst size");

endmodule
