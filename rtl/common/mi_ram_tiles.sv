// =============================================================================
// mi_ram_tiles.sv : RAM built from tiled ASAP7 macros
// =============================================================================

module mi_ram_tiles
  import mi_ram_pkg::*;
#(
    parameter  int WORDS        = 64,
    parameter  int WIDTH        = 32,
    parameter  bit TWO_PORT     = 1'b0,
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
  // ===========================================================================
  // Tiling
  // ===========================================================================
  localparam int SHAPE = best_shape(WORDS, WIDTH, TWO_PORT);
  localparam int TILE_WORDS = shape_words(SHAPE);
  localparam int TILE_WIDTH = shape_width(SHAPE);
  localparam int TILE_ADDR_W = $clog2(TILE_WORDS);
  localparam int ROWS = tile_rows(WORDS, SHAPE);
  localparam int COLUMNS = tile_columns(WIDTH, SHAPE);
  localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int PADDED_W = COLUMNS * TILE_WIDTH;

  localparam int GROUP_SHIFT = 3;
  localparam int GROUP_ROWS = 1 << GROUP_SHIFT;
  localparam int GROUPS = (ROWS + GROUP_ROWS - 1) / GROUP_ROWS;

  if (INPUT_STAGE && !TWO_PORT) begin : g_stage_check
    $error("mi_ram_tiles: INPUT_STAGE needs TWO_PORT");
  end

  logic [ROW_W-1:0]                  rd_row;
  logic [ROW_W-1:0]                  wr_row;
  logic                              port_rd_en;
  logic [ROW_W-1:0]                  port_rd_row;
  logic [ ROWS-1:0]                  row_rd_en;
  logic [ ROWS-1:0]                  row_wr_en;
  logic [ ROWS-1:0][TILE_ADDR_W-1:0] row_rd_addr;
  logic [ ROWS-1:0][TILE_ADDR_W-1:0] row_wr_addr;
  logic [ ROWS-1:0][   PADDED_W-1:0] row_wr_data;
  logic [ ROWS-1:0][   PADDED_W-1:0] row_rd_data;

  assign rd_row = (ROWS > 1) ? ROW_W'(i_rd_addr >> TILE_ADDR_W) : '0;
  assign wr_row = (ROWS > 1) ? ROW_W'(i_wr_addr >> TILE_ADDR_W) : '0;

  // No access reaches a macro in a cycle of reset. A staged access is dropped
  // as well when reset is low at the edge that would perform it, because the
  // staged enables may hold any value at the first edge of reset.
  if (!INPUT_STAGE) begin : g_direct
    // =========================================================================
    // Direct ports
    // =========================================================================
    logic                rd_en;
    logic                wr_en;
    logic [PADDED_W-1:0] wr_data_padded;

    assign rd_en          = i_rst_n & i_rd_en;
    assign wr_en          = i_rst_n & i_wr_en;
    assign port_rd_en     = rd_en;
    assign port_rd_row    = rd_row;
    assign wr_data_padded = PADDED_W'(i_wr_data);

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      assign row_rd_en[r]   = rd_en & (rd_row == ROW_W'(r));
      assign row_wr_en[r]   = wr_en & (wr_row == ROW_W'(r));
      assign row_rd_addr[r] = TILE_ADDR_W'(i_rd_addr);
      assign row_wr_addr[r] = TILE_ADDR_W'(i_wr_addr);
      assign row_wr_data[r] = wr_data_padded;
    end
  end else begin : g_staged
    // =========================================================================
    // Input stage per group of rows
    // =========================================================================
    // The ports carry next cycle's access. Each group of rows keeps its own
    // copy of it, so no net has to reach every tile. A group loads only for
    // an access to its own rows, which keeps the copies apart in synthesis and
    // leaves idle groups quiet.
    logic              stage_rd_en_r;
    logic [ ROW_W-1:0] stage_rd_row_r;
    logic [GROUPS-1:0] group_rd_en_r;
    logic [GROUPS-1:0] group_wr_en_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        stage_rd_en_r <= 1'b0;
      end else begin
        stage_rd_en_r <= i_rd_en;
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_rd_en) begin
        stage_rd_row_r <= rd_row;
      end
    end

    assign port_rd_en  = i_rst_n & stage_rd_en_r;
    assign port_rd_row = stage_rd_row_r;

    for (genvar g = 0; g < GROUPS; g++) begin : g_group
      localparam int FIRST_ROW = g * GROUP_ROWS;
      localparam int LAST_ROW = (FIRST_ROW + GROUP_ROWS < ROWS) ? FIRST_ROW + GROUP_ROWS - 1 :
          ROWS - 1;

      logic              rd_select;
      logic              wr_select;
      logic [ADDR_W-1:0] rd_addr_r;
      logic [ADDR_W-1:0] wr_addr_r;
      logic [ WIDTH-1:0] wr_data_r;
      logic [ ROW_W-1:0] rd_addr_row;
      logic [ ROW_W-1:0] wr_addr_row;

      assign rd_select = i_rd_en && ((32'(rd_row) >> GROUP_SHIFT) == g);
      assign wr_select = i_wr_en && ((32'(wr_row) >> GROUP_SHIFT) == g);

      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          group_rd_en_r[g] <= 1'b0;
          group_wr_en_r[g] <= 1'b0;
        end else begin
          group_rd_en_r[g] <= rd_select;
          group_wr_en_r[g] <= wr_select;
        end
      end

      always_ff @(posedge i_clk) begin
        if (rd_select) begin
          rd_addr_r <= i_rd_addr;
        end
        if (wr_select) begin
          wr_addr_r <= i_wr_addr;
          wr_data_r <= i_wr_data;
        end
      end

      assign rd_addr_row = (ROWS > 1) ? ROW_W'(rd_addr_r >> TILE_ADDR_W) : '0;
      assign wr_addr_row = (ROWS > 1) ? ROW_W'(wr_addr_r >> TILE_ADDR_W) : '0;

      for (genvar r = FIRST_ROW; r <= LAST_ROW; r++) begin : g_row
        assign row_rd_en[r]   = i_rst_n & group_rd_en_r[g] & (rd_addr_row == ROW_W'(r));
        assign row_wr_en[r]   = i_rst_n & group_wr_en_r[g] & (wr_addr_row == ROW_W'(r));
        assign row_rd_addr[r] = TILE_ADDR_W'(rd_addr_r);
        assign row_wr_addr[r] = TILE_ADDR_W'(wr_addr_r);
        assign row_wr_data[r] = PADDED_W'(wr_data_r);
      end
    end
  end

  // ===========================================================================
  // Macros
  // ===========================================================================
  for (genvar r = 0; r < ROWS; r++) begin : g_row
    for (genvar c = 0; c < COLUMNS; c++) begin : g_column
      logic [TILE_WIDTH-1:0] wd;
      logic [TILE_WIDTH-1:0] rd;

      assign wd = row_wr_data[r][c*TILE_WIDTH+:TILE_WIDTH];
      assign row_rd_data[r][c*TILE_WIDTH+:TILE_WIDTH] = rd;

      if (!TWO_PORT) begin : g_one_port
        logic                   ce;
        logic [TILE_ADDR_W-1:0] addr;

        assign ce   = row_rd_en[r] | row_wr_en[r];
        assign addr = row_wr_en[r] ? row_wr_addr[r] : row_rd_addr[r];

        if (SHAPE == SHAPE_256X256) begin : g_256x256
          fakeram7_256x256 u_macro (
              .clk    (i_clk),
              .ce_in  (ce),
              .we_in  (row_wr_en[r]),
              .addr_in(addr),
              .wd_in  (wd),
              .rd_out (rd)
          );
        end else if (SHAPE == SHAPE_64X256) begin : g_64x256
          fakeram7_64x256 u_macro (
              .clk    (i_clk),
              .ce_in  (ce),
              .we_in  (row_wr_en[r]),
              .addr_in(addr),
              .wd_in  (wd),
              .rd_out (rd)
          );
        end else if (SHAPE == SHAPE_2048X39) begin : g_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (i_clk),
              .ce_in  (ce),
              .we_in  (row_wr_en[r]),
              .addr_in(addr),
              .wd_in  (wd),
              .rd_out (rd)
          );
        end else if (SHAPE == SHAPE_128X64) begin : g_128x64
          fakeram7_128x64 u_macro (
              .clk    (i_clk),
              .ce_in  (ce),
              .we_in  (row_wr_en[r]),
              .addr_in(addr),
              .wd_in  (wd),
              .rd_out (rd)
          );
        end else begin : g_256x32
          fakeram7_256x32 u_macro (
              .clk    (i_clk),
              .ce_in  (ce),
              .we_in  (row_wr_en[r]),
              .addr_in(addr),
              .wd_in  (wd),
              .rd_out (rd)
          );
        end
      end else begin : g_two_port
        if (SHAPE == SHAPE_RF_128X64) begin : g_rf_128x64
          fakeregfile_128x64 u_macro (
              .rclk     (i_clk),
              .wclk     (i_clk),
              .ren_in   (row_rd_en[r]),
              .wen_in   (row_wr_en[r]),
              .raddr_in (row_rd_addr[r]),
              .waddr_in (row_wr_addr[r]),
              .wdata_in (wd),
              .wmask_in ({TILE_WIDTH{1'b1}}),
              .rdata_out(rd)
          );
        end else if (SHAPE == SHAPE_RF_64X64) begin : g_rf_64x64
          fakeregfile_64x64 u_macro (
              .rclk     (i_clk),
              .wclk     (i_clk),
              .ren_in   (row_rd_en[r]),
              .wen_in   (row_wr_en[r]),
              .raddr_in (row_rd_addr[r]),
              .waddr_in (row_wr_addr[r]),
              .wdata_in (wd),
              .wmask_in ({TILE_WIDTH{1'b1}}),
              .rdata_out(rd)
          );
        end else begin : g_rf_32x46
          fakeregfile_32x46 u_macro (
              .rclk     (i_clk),
              .wclk     (i_clk),
              .ren_in   (row_rd_en[r]),
              .wen_in   (row_wr_en[r]),
              .raddr_in (row_rd_addr[r]),
              .waddr_in (row_wr_addr[r]),
              .wdata_in (wd),
              .wmask_in ({TILE_WIDTH{1'b1}}),
              .rdata_out(rd)
          );
        end
      end
    end
  end

  // ===========================================================================
  // Read select and hold
  // ===========================================================================
  // The macro output is undefined after a cycle without a read, so the last
  // read word is held here. With OUTPUT_STAGE the held word is the output,
  // so the row select across the tile rows has a cycle of its own.
  logic                read_r;
  logic [   ROW_W-1:0] rd_row_r;
  logic [PADDED_W-1:0] rd_data_selected;
  logic [   WIDTH-1:0] hold_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_r <= 1'b0;
    end else begin
      read_r <= port_rd_en;
    end
  end

  always_ff @(posedge i_clk) begin
    if (read_r) begin
      hold_r <= rd_data_selected[WIDTH-1:0];
    end
    if (port_rd_en) begin
      rd_row_r <= port_rd_row;
    end
  end

  assign rd_data_selected = row_rd_data[rd_row_r];
  assign o_rd_data        = (read_r && !OUTPUT_STAGE) ? rd_data_selected[WIDTH-1:0] : hold_r;

  logic unused_padding;
  assign unused_padding = ^rd_data_selected;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_one_port_one_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) TWO_PORT || !(i_rd_en && i_wr_en))
  else $error("mi_ram_tiles: read and write in one cycle on a one-port RAM");
`endif
`endif

endmodule
