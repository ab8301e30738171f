// =============================================================================
// mi_ram_1p.sv : one-port RAM wrapper
// =============================================================================

module mi_ram_1p #(
    parameter  int WORDS  = 64,
    parameter  int WIDTH  = 32,
    localparam int ADDR_W = $clog2(WORDS)
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_en,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
);

`ifdef MI_ASAP7_MACROS
  localparam bit USE_MACROS = (WORDS * WIDTH > mi_ram_pkg::MACRO_MIN_BITS);
`else
  localparam bit USE_MACROS = 1'b0;
`endif

  if (!USE_MACROS) begin : g_flop

    // =========================================================================
    // Behavioural array
    // =========================================================================
    // No access reaches the array in reset
    logic [WIDTH-1:0] mem[WORDS];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_rst_n && i_en) begin
        if (i_we) begin
          mem[i_addr] <= i_wdata;
        end else begin
          rdata_r <= mem[i_addr];
        end
      end
    end

    assign o_rdata = rdata_r;

  end else begin : g_macro

    mi_ram_tiles #(
        .WORDS   (WORDS),
        .WIDTH   (WIDTH),
        .TWO_PORT(1'b0)
    ) u_tiles (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_rd_en  (i_en & ~i_we),
        .i_rd_addr(i_addr),
        .o_rd_data(o_rdata),
        .i_wr_en  (i_en & i_we),
        .i_wr_addr(i_addr),
        .i_wr_data(i_wdata)
    );

  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
  a_addr_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_en || 32'(i_addr) < WORDS)
  else $error("mi_ram_1p: address %0d out of range", i_addr);

endmodule
