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
  // ===========================================================================
  // Macro selection
  // ===========================================================================
  localparam int MACRO_MIN_BITS = 4096;
  localparam int NUM_SHAPES = 3;
  localparam int SHAPE_128X64 = 0;
  localparam int SHAPE_64X64 = 1;
  localparam int SHAPE_32X46 = 2;

  function automatic int shape_words(input int shape);
    case (shape)
      SHAPE_128X64: return 128;
      SHAPE_64X64:  return 64;
      SHAPE_32X46:  return 32;
      default:      return 1;
    endcase
  endfunction

  function automatic int shape_width(input int shape);
    case (shape)
      SHAPE_128X64: return 64;
      SHAPE_64X64:  return 64;
      SHAPE_32X46:  return 46;
      default:      return 1;
    endcase
  endfunction

  // LEF outline grown by the 2 um placement halo, in um^2
  function automatic int shape_footprint(input int shape);
    case (shape)
      SHAPE_128X64: return 465;
      SHAPE_64X64:  return 396;
      SHAPE_32X46:  return 210;
      default:      return 0;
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

    logic [TILE_ADDR_W-1:0]               rd_tile_addr;
    logic [TILE_ADDR_W-1:0]               wr_tile_addr;
    logic [      ROW_W-1:0]               rd_row;
    logic [      ROW_W-1:0]               wr_row;
    logic [   PADDED_W-1:0]               wr_data_padded;
    logic [       ROWS-1:0]               row_ren;
    logic [       ROWS-1:0]               row_wen;
    logic [       ROWS-1:0][PADDED_W-1:0] row_rd_data;

    assign rd_tile_addr   = TILE_ADDR_W'(i_rd_addr);
    assign wr_tile_addr   = TILE_ADDR_W'(i_wr_addr);
    assign rd_row         = (ROWS > 1) ? ROW_W'(i_rd_addr >> TILE_ADDR_W) : '0;
    assign wr_row         = (ROWS > 1) ? ROW_W'(i_wr_addr >> TILE_ADDR_W) : '0;
    assign wr_data_padded = PADDED_W'(i_wr_data);

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      assign row_ren[r] = i_rd_en & (rd_row == ROW_W'(r));
      assign row_wen[r] = i_wr_en & (wr_row == ROW_W'(r));

      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        if (SHAPE == SHAPE_128X64) begin : g_128x64
          fakeregfile_128x64 u_macro (
              .rclk     (i_clk),
              .wclk     (i_clk),
              .ren_in   (row_ren[r]),
              .wen_in   (row_wen[r]),
              .raddr_in (rd_tile_addr),
              .waddr_in (wr_tile_addr),
              .wdata_in (wr_data_padded[c*TILE_WIDTH+:TILE_WIDTH]),
              .wmask_in ({TILE_WIDTH{1'b1}}),
              .rdata_out(row_rd_data[r][c*TILE_WIDTH+:TILE_WIDTH])
          );
        end else if (SHAPE == SHAPE_64X64) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .rclk     (i_clk),
              .wclk     (i_clk),
              .ren_in   (row_ren[r]),
              .wen_in   (row_wen[r]),
              .raddr_in (rd_tile_addr),
              .waddr_in (wr_tile_addr),
              .wdata_in (wr_data_padded[c*TILE_WIDTH+:TILE_WIDTH]),
              .wmask_in ({TILE_WIDTH{1'b1}}),
              .rdata_out(row_rd_data[r][c*TILE_WIDTH+:TILE_WIDTH])
          );
        end else begin : g_32x46
          fakeregfile_32x46 u_macro (
              .rclk     (i_clk),
              .wclk     (i_clk),
              .ren_in   (row_ren[r]),
              .wen_in   (row_wen[r]),
              .raddr_in (rd_tile_addr),
              .waddr_in (wr_tile_addr),
              .wdata_in (wr_data_padded[c*TILE_WIDTH+:TILE_WIDTH]),
              .wmask_in ({TILE_WIDTH{1'b1}}),
              .rdata_out(row_rd_data[r][c*TILE_WIDTH+:TILE_WIDTH])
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
    logic [   ROW_W-1:0] rd_row_r;
    logic [PADDED_W-1:0] rd_data_selected;
    logic [   WIDTH-1:0] hold_r;

    always_ff @(posedge i_clk) begin
      read_r <= i_rd_en;
      if (read_r) begin
        hold_r <= rd_data_selected[WIDTH-1:0];
      end
      if (i_rd_en) begin
        rd_row_r <= rd_row;
      end
    end

    assign rd_data_selected = row_rd_data[rd_row_r];
    assign o_rd_data        = read_r ? rd_data_selected[WIDTH-1:0] : hold_r;

    logic unused_padding;
    assign unused_padding = ^rd_data_selected;

`endif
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
