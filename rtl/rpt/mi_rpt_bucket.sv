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
  // Tokens carry 32 fraction bits. The level register holds the bucket with
  // the gain of the last cycle added on top of the cap, so a report decided
  // on it can use the gain of the cycle in which the bucket fills. A report
  // uses at most the burst size. The tokens of a report leave with it, and
  // the rest is capped at the burst size before the next gain is added. The
  // level with and without the take are formed side by side, and the take
  // only selects between them.
  localparam int LEVEL_W = TOKEN_W + 1;

  logic                 gain_over;
  logic [  LEVEL_W-1:0] level_r;
  logic [  LEVEL_W-1:0] level_nxt;
  logic [TOKEN_INT_W:0] whole;
  logic [TOKEN_INT_W:0] whole_less;
  logic                 whole_full;
  logic                 whole_less_full;
  logic [  TOKEN_W-1:0] cap;
  logic [  TOKEN_W-1:0] kept;
  logic [  TOKEN_W-1:0] kept_less;
  logic [  LEVEL_W-1:0] sum;
  logic [  LEVEL_W-1:0] sum_less;

  assign gain_over = (gain_r[GAIN_W-1:TOKEN_W] != '0);
  assign cap = {i_burst, NO_FRACTION};

  assign whole = level_r[LEVEL_W-1:TOKEN_FRAC_W];
  assign whole_less = whole - (TOKEN_INT_W + 1)'(i_take_tokens);
  assign whole_full = whole >= (TOKEN_INT_W + 1)'(i_burst);
  assign whole_less_full = whole_less >= (TOKEN_INT_W + 1)'(i_burst);

  // Below the burst size the whole part fits its TOKEN_INT_W bits
  assign kept = whole_full ? cap : level_r[TOKEN_W-1:0];
  assign kept_less = whole_less_full ? cap :
      {whole_less[TOKEN_INT_W-1:0], level_r[TOKEN_FRAC_W-1:0]};

  assign sum = {1'b0, kept} + LEVEL_W'(gain_r[TOKEN_W-1:0]);
  assign sum_less = {1'b0, kept_less} + LEVEL_W'(gain_r[TOKEN_W-1:0]);

  // A gain past the whole range of the level fills the bucket for any take
  always_comb begin
    if (gain_over) begin
      level_nxt = '1;
    end else if (i_take) begin
      level_nxt = sum_less;
    end else begin
      level_nxt = sum;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      level_r <= '0;
    end else begin
      level_r <= level_nxt;
    end
  end

  assign o_tokens = whole_full ? i_burst : whole[TOKEN_INT_W-1:0];

  // ===========================================================================
  // Assertions
  // ===========================================================================
  a_take_whole :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_take |-> i_take_tokens != '0 && o_tokens >= TOKEN_INT_W'(i_take_tokens))
  else $error("mi_rpt_bucket: tokens taken from a bucket without them");

  logic [LEVEL_W-1:0] bound;

  assign bound = LEVEL_W'(cap) + LEVEL_W'(gain_r[TOKEN_W-1:0]);

  a_one_gain_over :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$past(
      gain_over
  ) |-> level_r <= $past(
      bound
  ))
  else $error("mi_rpt_bucket: level above the burst size and one gain");

endmodule
