// =============================================================================
// mi_fifo_dw_fv.sv : order and RAM port proof harness of mi_fifo_dw
// =============================================================================

module mi_fifo_dw_fv #(
    parameter  int DEPTH  = 4,
    parameter  int WIDTH  = 2,
    localparam int USED_W = $clog2(DEPTH + 1)
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input logic             i_push_valid,
    input logic [WIDTH-1:0] i_push_data,
    input logic             i_pop_ready
);

  // One entry carries the tag value, and the harness follows its position.
  // Other entries hold any value but the tag. Because the FIFO never looks
  // at the data, a tag pushed at any time into any fill level stands for
  // every entry.
  localparam logic [WIDTH-1:0] TAG = '1;
  localparam int RAM_WORDS = DEPTH / 2;
  localparam int STAGE_SLOTS = 5;

  logic              push_ready;
  logic              pop_valid;
  logic [ WIDTH-1:0] pop_data;
  logic [USED_W-1:0] used;

  mi_fifo_dw #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(i_push_valid),
      .o_push_ready(push_ready),
      .i_push_data (i_push_data),
      .o_pop_valid (pop_valid),
      .i_pop_ready (i_pop_ready),
      .o_pop_data  (pop_data),
      .o_used      (used)
  );

  // ===========================================================================
  // Tag tracking
  // ===========================================================================
  logic              reset_seen_r = 1'b0;
  logic              refused_r;
  logic [ WIDTH-1:0] refused_data_r;
  logic              tag_live_r;
  logic [USED_W-1:0] ahead_r;
  logic              push;
  logic              pop;
  logic              tag_push;
  logic              tag_pop;

  assign push     = i_push_valid & push_ready;
  assign pop      = pop_valid & i_pop_ready;
  assign tag_push = push & (i_push_data == TAG);
  assign tag_pop  = pop & (pop_data == TAG);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reset_seen_r <= 1'b1;
      refused_r    <= 1'b0;
      tag_live_r   <= 1'b0;
      ahead_r      <= '0;
    end else begin
      refused_r <= i_push_valid & ~push_ready;
      if (tag_push) begin
        tag_live_r <= 1'b1;
        ahead_r    <= used - USED_W'(pop);
      end else if (tag_live_r && pop) begin
        if (ahead_r == '0) begin
          tag_live_r <= 1'b0;
        end else begin
          ahead_r <= ahead_r - 1'b1;
        end
      end
    end
    refused_data_r <= i_push_data;
  end

  // ===========================================================================
  // Environment
  // ===========================================================================
  e_reset_first :
  assume property (@(posedge i_clk) reset_seen_r || !i_rst_n);

  e_push_held :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
      !refused_r || (i_push_valid && i_push_data == refused_data_r));

  e_one_tag :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) !tag_push || !tag_live_r);

  // ===========================================================================
  // Order, loss and duplication
  // ===========================================================================
  p_tag_offered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(tag_live_r && ahead_r == '0) || (pop_valid && pop_data == TAG))
  else $error("mi_fifo_dw_fv: tag not at the head after the entries ahead of it");

  p_tag_genuine :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !tag_pop || (tag_live_r && ahead_r == '0))
  else $error("mi_fifo_dw_fv: tag popped out of order or twice");

  p_tag_inside :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !tag_live_r || ahead_r < used)
  else $error("mi_fifo_dw_fv: tag tracked beyond the fill level");

  // ===========================================================================
  // RAM port
  // ===========================================================================
  logic ram_write_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ram_write_r <= 1'b0;
    end else begin
      ram_write_r <= u_dut.ram_write;
    end
  end

  p_port_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(u_dut.ram_write && u_dut.ram_read))
  else $error("mi_fifo_dw_fv: read and write on the one port");

  p_write_spaced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(u_dut.ram_write && ram_write_r))
  else $error("mi_fifo_dw_fv: writes in consecutive cycles");

  p_write_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !u_dut.ram_write || 32'(u_dut.ram_words_r) < RAM_WORDS)
  else $error("mi_fifo_dw_fv: write over an unread word");

  p_read_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !u_dut.ram_read || u_dut.ram_words_r != '0)
  else $error("mi_fifo_dw_fv: read of an unwritten word");

  p_stage_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(u_dut.stage_count_r) - 32'(pop) + 32'(u_dut.load_first) + 32'(u_dut.load_second) <=
      STAGE_SLOTS)
  else $error("mi_fifo_dw_fv: output stage overflow");

endmodule
