// =============================================================================
// mi_ram_1p.sv : one-port RAM wrapper
// =============================================================================

module mi_ram_1p #(
    parameter  int WORDS  = 64,
    parameter  int WIDTH  = 32,
    localparam int ADDR_W = $clog2(WORDS)
) (
    input  logic              i_clk,
    input  logic              i_en,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
);

`ifdef MI_ASAP7_MACROS
  // ===========================================================================
  // Macro selection
  // ===========================================================================
  localparam int MACRO_MIN_BITS = 4096;
  localparam int NUM_SHAPES = 5;
  localparam int SHAPE_256X256 = 0;
  localparam int SHAPE_64X256 = 1;
  localparam int SHAPE_2048X39 = 2;
  localparam int SHAPE_128X64 = 3;
  localparam int SHAPE_256X32 = 4;

  function automatic int shape_words(input int shape);
    case (shape)
      SHAPE_256X256: return 256;
      SHAPE_64X256:  return 64;
      SHAPE_2048X39: return 2048;
      SHAPE_128X64:  return 128;
      SHAPE_256X32:  return 256;
      default:       return 1;
    endcase
  endfunction

  function automatic int shape_width(input int shape);
    case (shape)
      SHAPE_256X256: return 256;
      SHAPE_64X256:  return 256;
      SHAPE_2048X39: return 39;
      SHAPE_128X64:  return 64;
      SHAPE_256X32:  return 32;
      default:       return 1;
    endcase
  endfunction

  // LEF outline grown by the 2 um placement halo, in um^2
  function automatic int shape_footprint(input int shape);
    case (shape)
      SHAPE_256X256: return 3278;
      SHAPE_64X256:  return 1892;
      SHAPE_2048X39: return 4151;
      SHAPE_128X64:  return 530;
      SHAPE_256X32:  return 569;
      default:       return 0;
    endcase
  endfunction

  function automatic int tile_count(input int shape);
    return ((WORDS + shape_words(shape) - 1) / shape_words(shape)) *
        ((WIDTH + shape_width(shape) - 1) / shape_width(shape));
  endfunction

  // Smallest total footprint, then fewest tiles
  function automatic int best_shape();
    int best;
    int best_cost;
    int cost;
    best = 0;
    best_cost = tile_count(0) * shape_footprint(0);
    for (int shape = 1; shape < NUM_SHAPES; shape++) begin
      cost = tile_count(shape) * shape_footprint(shape);
      if (cost < best_cost || (cost == best_cost && tile_count(shape) < tile_count(best))) begin
        best = shape;
        best_cost = cost;
      end
    end
    return best;
  endfunction

  localparam bit USE_MACROS = (WORDS * WIDTH > MACRO_MIN_BITS);
`else
  localparam bit USE_MACROS = 1'b0;
`endif

  if (!USE_MACROS) begin : g_flop

    // =========================================================================
    // Behavioural array
    // =========================================================================
    logic [WIDTH-1:0] mem[WORDS];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_en) begin
        if (i_we) begin
          mem[i_addr] <= i_wdata;
        end else begin
          rdata_r <= mem[i_addr];
        end
      end
    end

    assign o_rdata = rdata_r;

  end else begin : g_macro
`ifdef MI_ASAP7_MACROS

    // =========================================================================
    // Tiling
    // =========================================================================
    localparam int SHAPE = best_shape();
    localparam int TILE_WORDS = shape_words(SHAPE);
    localparam int TILE_WIDTH = shape_width(SHAPE);
    localparam int TILE_ADDR_W = $clog2(TILE_WORDS);
    localparam int ROWS = (WORDS + TILE_WORDS - 1) / TILE_WORDS;
    localparam int COLUMNS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
    localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int PADDED_W = COLUMNS * TILE_WIDTH;

    logic [TILE_ADDR_W-1:0]               tile_addr;
    logic [      ROW_W-1:0]               row;
    logic [   PADDED_W-1:0]               wdata_padded;
    logic [       ROWS-1:0]               row_ce;
    logic [       ROWS-1:0][PADDED_W-1:0] row_rdata;

    assign tile_addr    = TILE_ADDR_W'(i_addr);
    assign row          = (ROWS > 1) ? ROW_W'(i_addr >> TILE_ADDR_W) : '0;
    assign wdata_padded = PADDED_W'(i_wdata);

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      assign row_ce[r] = i_en & (row == ROW_W'(r));

      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        if (SHAPE == SHAPE_256X256) begin : g_256x256
          fakeram7_256x256 u_macro (
              .clk    (i_clk),
              .ce_in  (row_ce[r]),
              .we_in  (i_we),
              .addr_in(tile_addr),
              .wd_in  (wdata_padded[c*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (row_rdata[r][c*TILE_WIDTH+:TILE_WIDTH])
          );
        end else if (SHAPE == SHAPE_64X256) begin : g_64x256
          fakeram7_64x256 u_macro (
              .clk    (i_clk),
              .ce_in  (row_ce[r]),
              .we_in  (i_we),
              .addr_in(tile_addr),
              .wd_in  (wdata_padded[c*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (row_rdata[r][c*TILE_WIDTH+:TILE_WIDTH])
          );
        end else if (SHAPE == SHAPE_2048X39) begin : g_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (i_clk),
              .ce_in  (row_ce[r]),
              .we_in  (i_we),
              .addr_in(tile_addr),
              .wd_in  (wdata_padded[c*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (row_rdata[r][c*TILE_WIDTH+:TILE_WIDTH])
          );
        end else if (SHAPE == SHAPE_128X64) begin : g_128x64
          fakeram7_128x64 u_macro (
              .clk    (i_clk),
              .ce_in  (row_ce[r]),
              .we_in  (i_we),
              .addr_in(tile_addr),
              .wd_in  (wdata_padded[c*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (row_rdata[r][c*TILE_WIDTH+:TILE_WIDTH])
          );
        end else begin : g_256x32
          fakeram7_256x32 u_macro (
              .clk    (i_clk),
              .ce_in  (row_ce[r]),
              .we_in  (i_we),
              .addr_in(tile_addr),
              .wd_in  (wdata_padded[c*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (row_rdata[r][c*TILE_WIDTH+:TILE_WIDTH])
          );
        end
      end
    end

    // =========================================================================
    // Read select and hold
    // =========================================================================
    // The macro output is undefined after a cycle without a read, so the last
    // read word is held here.
    logic                read_r;
    logic [   ROW_W-1:0] row_r;
    logic [PADDED_W-1:0] rdata_selected;
    logic [   WIDTH-1:0] hold_r;

    always_ff @(posedge i_clk) begin
      read_r <= i_en & ~i_we;
      if (read_r) begin
        hold_r <= rdata_selected[WIDTH-1:0];
      end
      if (i_en & ~i_we) begin
        row_r <= row;
      end
    end

    assign rdata_selected = row_rdata[row_r];
    assign o_rdata        = read_r ? rdata_selected[WIDTH-1:0] : hold_r;

    logic unused_padding;
    assign unused_padding = ^rdata_selected;

`endif
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
  a_addr_range :
  assert property (@(posedge i_clk) !i_en || 32'(i_addr) < WORDS)
  else $error("mi_ram_1p: address %0d out of range", i_addr);

endmodule
