// =============================================================================
// mi_ram_2p.sv : two-port RAM wrapper, one read and one write
// =============================================================================

module mi_ram_2p #(
    parameter  int WORDS        = 64,
    parameter  int WIDTH        = 32,
    parameter  bit INPUT_STAGE  = 1'b0,
    parameter  bit OUTPUT_STAGE = 1'b0,
    localparam int ADDR_W       = $clog2(WORDS)
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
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
    // and a write of one address in one cycle return the old word. With
    // INPUT_STAGE every port is taken one cycle ahead, as the macro build
    // takes it, and read data follows the request by two cycles. With
    // OUTPUT_STAGE the read word is registered once more, one cycle later.
    logic [ WIDTH-1:0] mem       [WORDS];
    logic [ WIDTH-1:0] rd_data_r;
    logic              rd_en;
    logic [ADDR_W-1:0] rd_addr;
    logic              wr_en;
    logic [ADDR_W-1:0] wr_addr;
    logic [ WIDTH-1:0] wr_data;

    // No access reaches the array in a cycle of reset. A staged access is
    // dropped as well when reset is low at the edge that would perform it,
    // because the enables may hold any value at the first edge of reset.
    if (!INPUT_STAGE) begin : g_direct
      assign rd_en   = i_rst_n & i_rd_en;
      assign rd_addr = i_rd_addr;
      assign wr_en   = i_rst_n & i_wr_en;
      assign wr_addr = i_wr_addr;
      assign wr_data = i_wr_data;
    end else begin : g_staged
      logic              rd_en_r;
      logic [ADDR_W-1:0] rd_addr_r;
      logic              wr_en_r;
      logic [ADDR_W-1:0] wr_addr_r;
      logic [ WIDTH-1:0] wr_data_r;

      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          rd_en_r <= 1'b0;
          wr_en_r <= 1'b0;
        end else begin
          rd_en_r <= i_rd_en;
          wr_en_r <= i_wr_en;
        end
      end

      always_ff @(posedge i_clk) begin
        rd_addr_r <= i_rd_addr;
        wr_addr_r <= i_wr_addr;
        wr_data_r <= i_wr_data;
      end

      assign rd_en   = i_rst_n & rd_en_r;
      assign rd_addr = rd_addr_r;
      assign wr_en   = i_rst_n & wr_en_r;
      assign wr_addr = wr_addr_r;
      assign wr_data = wr_data_r;
    end

    always_ff @(posedge i_clk) begin
      if (rd_en) begin
        rd_data_r <= mem[rd_addr];
      end
      if (wr_en) begin
        mem[wr_addr] <= wr_data;
      end
    end

    if (!OUTPUT_STAGE) begin : g_out_direct
      assign o_rd_data = rd_data_r;
    end else begin : g_out_staged
      logic [WIDTH-1:0] out_r;

      always_ff @(posedge i_clk) begin
        out_r <= rd_data_r;
      end

      assign o_rd_data = out_r;
    end

  end else begin : g_macro

    mi_ram_tiles #(
        .WORDS       (WORDS),
        .WIDTH       (WIDTH),
        .TWO_PORT    (1'b1),
        .INPUT_STAGE (INPUT_STAGE),
        .OUTPUT_STAGE(OUTPUT_STAGE)
    ) u_tiles (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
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
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_rd_en || 32'(i_rd_addr) < WORDS)
  else $error("mi_ram_2p: read address %0d out of range", i_rd_addr);

  a_wr_addr_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_wr_en || 32'(i_wr_addr) < WORDS)
  else $error("mi_ram_2p: write address %0d out of range", i_wr_addr);

endmodule
