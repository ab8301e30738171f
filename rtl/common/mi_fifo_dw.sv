// =============================================================================
// mi_fifo_dw.sv : FIFO on a one-port RAM of double width
// =============================================================================

module mi_fifo_dw #(
    parameter  int DEPTH  = 16,
    parameter  int WIDTH  = 32,
    localparam int USED_W = $clog2(DEPTH + 1)
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_push_valid,
    output logic              o_push_ready,
    input  logic [ WIDTH-1:0] i_push_data,
    output logic              o_pop_valid,
    input  logic              i_pop_ready,
    output logic [ WIDTH-1:0] o_pop_data,
    output logic [USED_W-1:0] o_used
);

  localparam int RAM_WORDS = DEPTH / 2;
  localparam int RAM_ADDR_W = $clog2(RAM_WORDS);
  localparam int RAM_COUNT_W = $clog2(RAM_WORDS + 1);
  localparam int STAGE_SLOTS = 5;
  localparam int STAGE_W = $clog2(STAGE_SLOTS + 1);

  if (DEPTH % 2 != 0 || DEPTH < 4) begin : g_depth_check
    $error("mi_fifo_dw: DEPTH must be even and at least 4");
  end

  // ===========================================================================
  // Handshakes
  // ===========================================================================
  logic [ USED_W-1:0] used_r;
  logic               push_ready_r;
  logic [STAGE_W-1:0] stage_count_r;
  logic               push;
  logic               pop;

  assign o_push_ready = push_ready_r;
  assign o_pop_valid  = (stage_count_r != '0);
  assign o_used       = used_r;
  assign push         = i_push_valid & push_ready_r;
  assign pop          = o_pop_valid & i_pop_ready;

  // ===========================================================================
  // Routing
  // ===========================================================================
  // Entries flow from the unpaired input register through the RAM into the
  // output stage, and skip the RAM while it and the read in flight are empty.
  // Decisions use the output stage room before this cycle's pop, so the RAM
  // port never depends on i_pop_ready.
  logic                   single_valid_r;
  logic [      WIDTH-1:0] single_data_r;
  logic                   read_pending_r;
  logic [RAM_COUNT_W-1:0] ram_words_r;
  logic [ RAM_ADDR_W-1:0] wr_ptr_r;
  logic [ RAM_ADDR_W-1:0] rd_ptr_r;
  logic [    STAGE_W-1:0] room;
  logic                   middle_empty;

  logic                   single_valid_nxt;
  logic                   single_load;
  logic                   ram_write;
  logic                   ram_read;
  logic                   load_first;
  logic                   load_second;
  logic [      WIDTH-1:0] first_data;
  logic [      WIDTH-1:0] second_data;
  logic [    2*WIDTH-1:0] ram_rdata;

  assign room         = STAGE_W'(STAGE_SLOTS) - stage_count_r;
  assign middle_empty = ~read_pending_r & (ram_words_r == '0);

  always_comb begin
    single_valid_nxt = single_valid_r;
    single_load      = 1'b0;
    ram_write        = 1'b0;
    load_first       = 1'b0;
    load_second      = 1'b0;
    first_data       = ram_rdata[WIDTH-1:0];
    second_data      = ram_rdata[2*WIDTH-1:WIDTH];

    if (read_pending_r) begin
      load_first  = 1'b1;
      load_second = 1'b1;
    end

    if (middle_empty && !single_valid_r) begin
      if (push && room != '0) begin
        load_first = 1'b1;
        first_data = i_push_data;
      end else if (push) begin
        single_valid_nxt = 1'b1;
        single_load      = 1'b1;
      end
    end else if (middle_empty) begin
      if (room != '0) begin
        load_first       = 1'b1;
        first_data       = single_data_r;
        single_valid_nxt = 1'b0;
        if (push && room > STAGE_W'(1)) begin
          load_second = 1'b1;
          second_data = i_push_data;
        end else if (push) begin
          single_valid_nxt = 1'b1;
          single_load      = 1'b1;
        end
      end else if (push) begin
        ram_write        = 1'b1;
        single_valid_nxt = 1'b0;
      end
    end else if (push) begin
      if (single_valid_r) begin
        ram_write        = 1'b1;
        single_valid_nxt = 1'b0;
      end else begin
        single_valid_nxt = 1'b1;
        single_load      = 1'b1;
      end
    end
  end

  // Writes take the port first, and they come at most every other cycle
  assign ram_read = (ram_words_r != '0) && !ram_write &&
      (32'(stage_count_r) + (read_pending_r ? 32'd2 : 32'd0) + 32'd2 <= STAGE_SLOTS);

  // ===========================================================================
  // RAM
  // ===========================================================================
  logic ram_enable;

  assign ram_enable = ram_write | ram_read;

  mi_ram_1p #(
      .WORDS(RAM_WORDS),
      .WIDTH(2 * WIDTH)
  ) u_ram (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (ram_enable),
      .i_we   (ram_write),
      .i_addr (ram_write ? wr_ptr_r : rd_ptr_r),
      .i_wdata({i_push_data, single_data_r}),
      .o_rdata(ram_rdata)
  );

  function automatic logic [RAM_ADDR_W-1:0] next_pointer(input logic [RAM_ADDR_W-1:0] pointer);
    return (32'(pointer) == RAM_WORDS - 1) ? '0 : pointer + 1'b1;
  endfunction

  // ===========================================================================
  // Output stage
  // ===========================================================================
  logic [STAGE_SLOTS-1:0][WIDTH-1:0] stage_data_r;
  logic [STAGE_SLOTS-1:0][WIDTH-1:0] stage_data_nxt;
  logic [    STAGE_W-1:0]            stage_base;
  logic [    STAGE_W-1:0]            stage_count_nxt;

  assign stage_base = stage_count_r - STAGE_W'(pop);
  assign stage_count_nxt = stage_base + STAGE_W'(load_first) + STAGE_W'(load_second);

  always_comb begin
    for (int slot = 0; slot < STAGE_SLOTS; slot++) begin
      stage_data_nxt[slot] = stage_data_r[slot];
      if (pop && slot < STAGE_SLOTS - 1) begin
        stage_data_nxt[slot] = stage_data_r[slot+1];
      end
      if (load_first && 32'(stage_base) == slot) begin
        stage_data_nxt[slot] = first_data;
      end
      if (load_second && 32'(stage_base) + 1 == slot) begin
        stage_data_nxt[slot] = second_data;
      end
    end
  end

  assign o_pop_data = stage_data_r[0];

  // ===========================================================================
  // Registers
  // ===========================================================================
  logic [USED_W-1:0] used_nxt;

  assign used_nxt = used_r + USED_W'(push) - USED_W'(pop);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      used_r         <= '0;
      push_ready_r   <= 1'b0;
      stage_count_r  <= '0;
      single_valid_r <= 1'b0;
      read_pending_r <= 1'b0;
      ram_words_r    <= '0;
      wr_ptr_r       <= '0;
      rd_ptr_r       <= '0;
    end else begin
      used_r         <= used_nxt;
      push_ready_r   <= (32'(used_nxt) < DEPTH);
      stage_count_r  <= stage_count_nxt;
      single_valid_r <= single_valid_nxt;
      read_pending_r <= ram_read;
      ram_words_r    <= ram_words_r + RAM_COUNT_W'(ram_write) - RAM_COUNT_W'(ram_read);
      if (ram_write) begin
        wr_ptr_r <= next_pointer(wr_ptr_r);
      end
      if (ram_read) begin
        rd_ptr_r <= next_pointer(rd_ptr_r);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    stage_data_r <= stage_data_nxt;
    if (single_load) begin
      single_data_r <= i_push_data;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
  // Each property is one clocked expression, so formal tools read it too
  logic             refused_r;
  logic [WIDTH-1:0] refused_data_r;
  logic             into_empty_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      refused_r    <= 1'b0;
      into_empty_r <= 1'b0;
    end else begin
      refused_r    <= i_push_valid & ~o_push_ready;
      into_empty_r <= push & (used_r == '0);
    end
  end

  always_ff @(posedge i_clk) begin
    refused_data_r <= i_push_data;
  end

  // A push offered while o_push_ready is low is not taken. The producer must
  // hold it, with its data, until it is taken, or it is lost.
  a_push_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !refused_r || i_push_valid)
  else $error("mi_fifo_dw: refused push withdrawn");

  a_push_data_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !refused_r || i_push_data == refused_data_r)
  else $error("mi_fifo_dw: refused push data changed");

  a_used_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(used_r) <= DEPTH)
  else $error("mi_fifo_dw: used count %0d out of range", used_r);

  a_used_sum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(used_r) == 32'(stage_count_r) + 32'(single_valid_r) +
      2 * (32'(read_pending_r) + 32'(ram_words_r)))
  else $error("mi_fifo_dw: entry count mismatch");

  logic [31:0] wr_ptr_expected;

  assign wr_ptr_expected = (32'(rd_ptr_r) + 32'(ram_words_r) >= RAM_WORDS) ?
      32'(rd_ptr_r) + 32'(ram_words_r) - RAM_WORDS : 32'(rd_ptr_r) + 32'(ram_words_r);

  a_pointers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(rd_ptr_r) < RAM_WORDS && 32'(ram_words_r) <= RAM_WORDS &&
      32'(wr_ptr_r) == wr_ptr_expected)
  else $error("mi_fifo_dw: RAM pointers inconsistent");

  a_ready_not_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_push_ready || 32'(used_r) < DEPTH)
  else $error("mi_fifo_dw: ready while full");

  a_pass_through :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !into_empty_r || o_pop_valid)
  else $error("mi_fifo_dw: push into empty FIFO not visible after one cycle");

  // Bounded latency at its tightest: every held entry is offered at once
  a_offer_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pop_valid == (used_r != '0))
  else $error("mi_fifo_dw: %0d entries held but none offered", used_r);

endmodule
