// =============================================================================
// tb_mi_fifo_dw_fv.sv : random run of the FIFO proof harness
// =============================================================================

module tb_mi_fifo_dw_fv;

  import mi_tb_pkg::*;

  parameter int DEPTH = 8;

  localparam int WIDTH = 2;
  localparam logic [WIDTH-1:0] TAG = '1;
  localparam int RUN_CYCLES = 200000;
  localparam int MIN_TAGS = 5000;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  logic             push_valid;
  logic [WIDTH-1:0] push_data;
  logic             pop_ready;

  mi_fifo_dw_fv #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_fv (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_push_valid(push_valid),
      .i_push_data (push_data),
      .i_pop_ready (pop_ready)
  );

  // ===========================================================================
  // Traffic within the harness assumptions
  // ===========================================================================
  mi_tb_random              rng;
  int unsigned              tags;
  int unsigned              resets;
  int                       push_density;
  int                       pop_density;
  logic                     held;

  initial begin
    longint unsigned seed;
    seed         = run_seed();
    rng          = new(seed);
    tags         = 0;
    resets       = 0;
    push_density = 60;
    pop_density  = 60;
    rst_n        = 1'b0;
    push_valid   = 1'b0;
    push_data    = '0;
    pop_ready    = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    held  = 1'b0;

    // Refusal and tag pop are taken after the inputs settle, before the edge
    for (int cycle = 0; cycle < RUN_CYCLES; cycle++) begin
      @(negedge clk);

      if (rng.chance(1)) begin
        push_density = int'(rng.below(101));
        pop_density  = int'(rng.below(101));
      end

      if (rng.below(20000) == 0) begin
        rst_n      = 1'b0;
        push_valid = 1'b0;
        pop_ready  = 1'b0;
        resets++;
      end else begin
        rst_n     = 1'b1;
        pop_ready = rng.chance(pop_density);
        if (!held) begin
          push_valid = rng.chance(push_density);
          if (!u_fv.tag_live_r && rng.chance(20)) begin
            push_data = TAG;
          end else begin
            push_data = WIDTH'(rng.below(2 ** WIDTH - 1));
          end
        end
      end

      #1;
      held = rst_n && push_valid && !u_fv.push_ready;
      if (rst_n && u_fv.tag_pop) begin
        tags++;
      end
    end

    $display("tb_mi_fifo_dw_fv: depth %0d, %0d tags tracked, %0d resets", DEPTH, tags, resets);
    if (tags < MIN_TAGS) begin
      $display("ERROR: only %0d tags tracked", tags);
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
