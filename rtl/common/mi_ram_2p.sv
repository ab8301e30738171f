// =============================================================================
// mi_ram_2p.sv : two-port RAM wrapper, one read and one write
// =============================================================================

module mi_ram_2p #(
    parameter  int WORDS  = 64,
    parameter  int WIDTH  = 32,
    localparam int ADDR_W = $clog2(WORDS)
) (
    input  logic              i_clk,
    input  logic              i_rd_en,
    input  logic [ADDR_W-1:0] i_rd_addr,
    output logic [ WIDTH-1:0] o_rd_data,
    input  logic              i_wr_en,
    input  logic [ADDR_W-1:0] i_wr_addr,
    input  logic [ WIDTH-1:0] i_wr_data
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
    // The read samples the array before this cycle's write lands, so a read
    // and a write of one address in one cycle return the old word.
    logic [WIDTH-1:0] mem[WORDS];
    logic [WIDTH-1:0] rd_data_r;

    always_ff @(posedge i_clk) begin
      if (i_rd_en) begin
        rd_data_r <= mem[i_rd_addr];
      end
      if (i_wr_en) begin
        mem[i_wr_addr] <= i_wr_data;
      end
    end

    assign o_rd_data = rd_data_r;

  end else begin : g_macro

    mi_ram_tiles #(
        .WORDS   (WORDS),
        .WIDTH   (WIDTH),
        .TWO_PORT(1'b1)
    ) u_tiles (
        .i_clk    (i_clk),
        .i_rd_en  (i_rd_en),
        .i_rd_addr(i_rd_addr),
        .o_rd_data(o_rd_data),
        .i_wr_en  (i_wr_en),
        .i_wr_addr(i_wr_addr),
        .i_wr_data(i_wr_data)
    );

  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
  a_rd_addr_range :
  assert property (@(posedge i_clk) !i_rd_en || 32'(i_rd_addr) < WORDS)
  else $error("mi_ram_2p: read address %0d out of range", i_rd_addr);

  a_wr_addr_range :
  assert property (@(posedge i_clk) !i_wr_en || 32'(i_wr_addr) < WORDS)
  else $error("mi_ram_2p: write address %0d out of range", i_wr_addr);

endmodule
