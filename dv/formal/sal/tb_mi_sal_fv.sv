// =============================================================================
// tb_mi_sal_fv.sv : random run of the forwarding proof harness
// =============================================================================

module tb_mi_sal_fv;

  import mi_pkg::*;
  import mi_tb_pkg::*;

  parameter int RD_TO_EX = 2;

  localparam int WORDS = 4;
  localparam int HALF_W = 4;
  localparam int IDX_W = $clog2(WORDS);
  localparam int RUN_CYCLES = 200000;
  localparam int MIN_TRACKED = 20000;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  logic                    rd_valid;
  logic       [ IDX_W-1:0] rd_index;
  logic                    op_valid;
  logic                    op_write;
  sal_instr_t              instr;
  logic       [HALF_W-1:0] cmp_value;
  logic       [HALF_W-1:0] lo_value;
  logic       [HALF_W-1:0] hi_value;

  // ===========================================================================
  // One harness per tracked index, all on the same traffic
  // ===========================================================================
  logic       [ WORDS-1:0] tracked;

  for (genvar t = 0; t < WORDS; t++) begin : g_track
    mi_sal_fv #(
        .WORDS   (WORDS),
        .HALF_W  (HALF_W),
        .RD_TO_EX(RD_TO_EX)
    ) u_fv (
        .i_clk      (clk),
        .i_rst_n    (rst_n),
        .i_rd_valid (rd_valid),
        .i_rd_index (rd_index),
        .i_op_valid (op_valid),
        .i_op_write (op_write),
        .i_instr    (instr),
        .i_cmp_value(cmp_value),
        .i_lo_value (lo_value),
        .i_hi_value (hi_value),
        .i_track    (IDX_W'(t))
    );
    assign tracked[t] = u_fv.expect_r;
  end

  // ===========================================================================
  // Traffic within the harness assumptions
  // ===========================================================================
  mi_tb_random                rng;
  logic        [RD_TO_EX-1:1] issued;
  int unsigned                sweep_left;
  int unsigned                checks;
  int unsigned                resets;
  int                         density;

  initial begin
    longint unsigned seed;
    seed       = run_seed();
    rng        = new(seed);
    checks     = 0;
    resets     = 0;
    issued     = '0;
    density    = 80;
    rst_n      = 1'b0;
    rd_valid   = 1'b0;
    rd_index   = '0;
    op_valid   = 1'b0;
    op_write   = 1'b0;
    instr      = '0;
    cmp_value  = '0;
    lo_value   = '0;
    hi_value   = '0;
    sweep_left = WORDS;
    @(negedge clk);
    rst_n = 1'b1;

    for (int cycle = 0; cycle < RUN_CYCLES; cycle++) begin
      @(negedge clk);
      checks += $countones(tracked);

      // operation of the read RD_TO_EX - 1 cycles ago
      op_valid  = issued[RD_TO_EX-1] && rng.chance(85);
      op_write  = rng.chance(85);
      instr     = sal_instr_t'(rng.bits($bits(sal_instr_t)));
      cmp_value = HALF_W'(rng.next());
      lo_value  = HALF_W'(rng.next());
      hi_value  = HALF_W'(rng.next());

      if (rng.chance(2)) begin
        density = 20 + int'(rng.below(81));
      end

      if (rng.below(5000) == 0) begin
        rst_n      = 1'b0;
        op_valid   = 1'b0;
        rd_valid   = 1'b0;
        issued     = '0;
        sweep_left = WORDS + 1;
        resets++;
      end else begin
        rst_n    = 1'b1;
        rd_valid = (sweep_left == 0) && rng.chance(density);
        rd_index = IDX_W'(rng.below(WORDS));
        if (sweep_left != 0) begin
          sweep_left--;
        end
        for (int k = RD_TO_EX - 1; k > 1; k--) begin
          issued[k] = issued[k-1];
        end
        issued[1] = rd_valid;
      end
    end

    $display("tb_mi_sal_fv: read to execute %0d, %0d tracked accesses, %0d resets", RD_TO_EX,
             checks, resets);
    if (checks < MIN_TRACKED) begin
      $display("ERROR: only %0d tracked accesses", checks);
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
