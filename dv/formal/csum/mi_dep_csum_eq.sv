// =============================================================================
// mi_dep_csum_eq.sv : checksum unit against one of its mutants
// =============================================================================

module mi_dep_csum_eq
  import mi_pkg::*;
  import mi_dep_pkg::*;
#(
    localparam int PIPE_STAGES = 5,
    localparam int STEP_W      = $clog2(PIPE_STAGES + 1)
) (
    input logic                              i_clk,
    input window_t                           i_window,
    input dep_hdr_t [    NUM_INST-1:0]       i_hdr,
    input logic     [  HALF_IDX_W-1:0]       i_shim_half,
    input logic     [     WORDS_W-1:0]       i_ins_words,
    input logic     [MD_MAX_WORDS-1:0][31:0] i_md,
    input logic                              i_strip,
    input logic     [  HALF_POS_W-1:0]       i_block_end,
    input logic     [      HALF_W-1:0]       i_body_sum,
    input window_t                           i_edited
);

  // The unit is a pipeline of PIPE_STAGES register stages with no enable
  // and no feedback, so from that many cycles on its output depends on the
  // inputs alone. Outputs are compared from then on, and a bounded check
  // one step deeper than that covers every later cycle too.
  window_t original;
  window_t mutant;

  mi_dep_csum u_original (
      .i_clk      (i_clk),
      .i_window   (i_window),
      .i_hdr      (i_hdr),
      .i_shim_half(i_shim_half),
      .i_ins_words(i_ins_words),
      .i_md       (i_md),
      .i_strip    (i_strip),
      .i_block_end(i_block_end),
      .i_body_sum (i_body_sum),
      .i_edited   (i_edited),
      .o_window   (original)
  );

  mi_dep_csum_mutant u_mutant (
      .i_clk      (i_clk),
      .i_window   (i_window),
      .i_hdr      (i_hdr),
      .i_shim_half(i_shim_half),
      .i_ins_words(i_ins_words),
      .i_md       (i_md),
      .i_strip    (i_strip),
      .i_block_end(i_block_end),
      .i_body_sum (i_body_sum),
      .i_edited   (i_edited),
      .o_window   (mutant)
  );

  // ===========================================================================
  // Pipeline fill
  // ===========================================================================
  logic [STEP_W-1:0] step_r = '0;

  always_ff @(posedge i_clk) begin
    if (32'(step_r) < PIPE_STAGES) begin
      step_r <= step_r + 1'b1;
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  p_same_window :
  assert property (@(posedge i_clk) 32'(step_r) < PIPE_STAGES || original == mutant)
  else $error("mi_dep_csum_eq: mutant output differs");

endmodule
