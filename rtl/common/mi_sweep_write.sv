// =============================================================================
// mi_sweep_write.sv : RAM write port shared with the reset sweep
// =============================================================================

module mi_sweep_write
  import mi_pkg::*;
#(
    parameter  int WORDS  = 64,
    parameter  int WIDTH  = 32,
    localparam int ADDR_W = $clog2(WORDS)
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    // Write of the unit
    input  logic                    i_wr_valid,
    input  logic [      ADDR_W-1:0] i_wr_addr,
    input  logic [       WIDTH-1:0] i_wr_data,
    // Reset sweep
    input  logic                    i_sweep_active,
    input  logic [SWEEP_ADDR_W-1:0] i_sweep_addr,
    // RAM write port
    output logic                    o_wr_en,
    output logic [      ADDR_W-1:0] o_wr_addr,
    output logic [       WIDTH-1:0] o_wr_data
);

  // ===========================================================================
  // Port select
  // ===========================================================================
  // The sweep writes the all-zero code word, which is a valid SECDED word of
  // zero data. The RAM wrapper drops every access in reset, so none of these
  // terms is gated with it here.
  logic sweep_write;

  assign sweep_write = i_sweep_active && (32'(i_sweep_addr) < WORDS);
  assign o_wr_en     = i_wr_valid || sweep_write;
  assign o_wr_addr   = i_wr_valid ? i_wr_addr : ADDR_W'(i_sweep_addr);
  assign o_wr_data   = i_wr_valid ? i_wr_data : '0;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  a_one_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_wr_valid && sweep_write))
  else $error("mi_sweep_write: unit write and sweep write in one cycle");

endmodule
