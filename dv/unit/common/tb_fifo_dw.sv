// =============================================================================
// tb_fifo_dw.sv : random and full-rate test of the double-width FIFO
// =============================================================================

module tb_fifo_dw;

  localparam int NUM_CASES = 5;

  logic                 clk;
  logic [NUM_CASES-1:0] done;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  tb_case_control #(
      .NUM_CASES  (NUM_CASES),
      .CYCLE_LIMIT(1_000_000)
  ) u_control (
      .i_clk (clk),
      .i_done(done)
  );

  // ===========================================================================
  // Cases
  // ===========================================================================
  tb_fifo_dw_case #(
      .DEPTH  (8),
      .WIDTH  (8),
      .CASE_ID(0)
  ) u_case_8x8 (
      .clk   (clk),
      .o_done(done[0])
  );

  tb_fifo_dw_case #(
      .DEPTH  (10),
      .WIDTH  (12),
      .CASE_ID(1)
  ) u_case_10x12 (
      .clk   (clk),
      .o_done(done[1])
  );

  tb_fifo_dw_case #(
      .DEPTH  (16),
      .WIDTH  (8),
      .CASE_ID(2)
  ) u_case_16x8 (
      .clk   (clk),
      .o_done(done[2])
  );

  tb_fifo_dw_case #(
      .DEPTH  (256),
      .WIDTH  (40),
      .CASE_ID(3)
  ) u_case_256x40 (
      .clk   (clk),
      .o_done(done[3])
  );

  tb_fifo_dw_case #(
      .DEPTH  (1024),
      .WIDTH  (16),
      .CASE_ID(4)
  ) u_case_1024x16 (
      .clk   (clk),
      .o_done(done[4])
  );

  // ===========================================================================
  // Verdict
  // ===========================================================================
  initial begin
    u_control.wait_for_cases();
    if (u_control.census_requested()) begin
      u_control.expect_instances("fakeram7_128x64", 2);
      u_control.expect_instances("fakeram7_256x32", 2);
    end
    u_control.finish_cases("tb_fifo_dw");
  end

endmodule

// =============================================================================
// One configuration against a queue
// =============================================================================
module tb_fifo_dw_case #(
    parameter int DEPTH   = 16,
    parameter int WIDTH   = 8,
    parameter int CASE_ID = 0
) (
    input  logic clk,
    output logic o_done
);

  localparam int USED_W = $clog2(DEPTH + 1);
  localparam int SUSTAIN_CYCLES = 10_000;

  logic              rst_n;
  logic              push_valid;
  logic              push_ready;
  logic [ WIDTH-1:0] push_data;
  logic              pop_valid;
  logic              pop_ready;
  logic [ WIDTH-1:0] pop_data;
  logic [USED_W-1:0] used;

  mi_fifo_dw #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_push_valid(push_valid),
      .o_push_ready(push_ready),
      .i_push_data (push_data),
      .o_pop_valid (pop_valid),
      .i_pop_ready (pop_ready),
      .o_pop_data  (pop_data),
      .o_used      (used)
  );

  // ===========================================================================
  // Reference queue and cycle step
  // ===========================================================================
  mi_tb_pkg::mi_tb_random             rng;
  logic                   [WIDTH-1:0] model           [$];
  bit                                 last_edge_reset;
  bit                                 expect_valid;
  bit                                 push_taken;
  int unsigned                        sequence_number;
  longint                             pushes;
  longint                             pops;
  longint                             resets;

  // Checks the state left by the last clock edge, then drives the next cycle.
  // A refused push is held with its data, as the producer rules require.
  task automatic step(input bit want_push, input bit want_pop, input bit reset,
                      input bit no_bubble);
    bit accept_push;
    bit accept_pop;

    @(negedge clk);

    if (last_edge_reset) begin
      if (push_ready || pop_valid || used != '0) begin
        $error("case %0d: outputs not cleared by reset", CASE_ID);
      end
    end else begin
      if (32'(used) != model.size()) begin
        $error("case %0d: used %0d, expected %0d", CASE_ID, used, model.size());
      end
      if (push_ready != (model.size() < DEPTH)) begin
        $error("case %0d: push ready %0b with %0d held", CASE_ID, push_ready, model.size());
      end
      if (expect_valid && !pop_valid) begin
        $error("case %0d: push into empty FIFO not visible after one cycle", CASE_ID);
      end
      if (pop_valid && (model.size() == 0 || pop_data !== model[0])) begin
        $error("case %0d: pop data %h, expected %h", CASE_ID, pop_data,
               model.size() == 0 ? WIDTH'(0) : model[0]);
      end
      if (no_bubble && !(pop_valid && push_ready)) begin
        $error("case %0d: bubble at full rate (pop valid %0b, push ready %0b, %0d held)", CASE_ID,
               pop_valid, push_ready, model.size());
      end
    end

    rst_n = !reset;
    if (!push_valid || push_taken || last_edge_reset) begin
      push_valid = want_push;
      if (want_push) begin
        push_data = WIDTH'({rng.bits(WIDTH), 16'(sequence_number)});
        sequence_number++;
      end
    end
    pop_ready = want_pop;

    accept_push = rst_n && push_valid && push_ready;
    accept_pop = rst_n && pop_ready && pop_valid;
    expect_valid = accept_push && model.size() == 0;
    push_taken = accept_push;
    if (!rst_n) begin
      model.delete();
      resets++;
    end else begin
      if (accept_pop) begin
        void'(model.pop_front());
        pops++;
      end
      if (accept_push) begin
        model.push_back(push_data);
        pushes++;
      end
    end
    last_edge_reset = !rst_n;
  endtask

  // ===========================================================================
  // Phases
  // ===========================================================================
  task automatic run_random(input int cycles, input int push_percent, input int pop_percent,
                            input bit with_resets);
    int reset_left;
    reset_left = 0;
    for (int i = 0; i < cycles; i++) begin
      if (with_resets && reset_left == 0 && rng.below(1000) < 3) begin
        reset_left = 1 + int'(rng.below(3));
      end
      step(rng.chance(push_percent), rng.chance(pop_percent), reset_left != 0, 1'b0);
      if (reset_left != 0) begin
        reset_left--;
      end
    end
  endtask

  // Bursts and gaps of random length on each side
  task automatic run_bursts(input int cycles);
    int push_left;
    int pop_left;
    bit push_on;
    bit pop_on;
    push_left = 0;
    pop_left  = 0;
    push_on   = 1'b0;
    pop_on    = 1'b0;
    for (int i = 0; i < cycles; i++) begin
      if (push_left == 0) begin
        push_on   = !push_on;
        push_left = 1 + int'(rng.below(push_on ? 3 * DEPTH : 2 * DEPTH));
      end
      if (pop_left == 0) begin
        pop_on   = !pop_on;
        pop_left = 1 + int'(rng.below(pop_on ? 3 * DEPTH : 2 * DEPTH));
      end
      step(push_on, pop_on, 1'b0, 1'b0);
      push_left--;
      pop_left--;
    end
  endtask

  task automatic apply_reset(input int cycles);
    for (int i = 0; i < cycles; i++) begin
      step(1'b0, 1'b0, 1'b1, 1'b0);
    end
  endtask

  // Fill to a level with pops held off, then push and pop every cycle
  task automatic run_sustained(input int level);
    apply_reset(2);
    step(1'b0, 1'b0, 1'b0, 1'b0);
    while (model.size() < level) begin
      step(1'b1, 1'b0, 1'b0, 1'b0);
    end
    for (int i = 0; i < SUSTAIN_CYCLES; i++) begin
      step(1'b1, 1'b1, 1'b0, i >= 1);
    end
    // At level 0 the entry in flight through the stage counts as held
    if (model.size() != ((level == 0) ? 1 : level)) begin
      $error("case %0d: level %0d drifted to %0d", CASE_ID, level, model.size());
    end
  endtask

  initial begin
    longint pops_before;

    rng = new(mi_tb_pkg::run_seed() + 64'(CASE_ID) * 64'd15485863);
    o_done = 1'b0;
    rst_n = 1'b0;
    push_valid = 1'b0;
    push_data = '0;
    pop_ready = 1'b0;
    last_edge_reset = 1'b1;
    expect_valid = 1'b0;
    push_taken = 1'b0;
    sequence_number = 0;
    pushes = 0;
    pops = 0;
    resets = 0;

    // Random traffic
    apply_reset(3);
    run_random(3000, 100, 100, 1'b0);
    run_random(2000, 80, 30, 1'b0);
    run_random(2000, 30, 80, 1'b0);
    run_random(3000, 50, 50, 1'b0);
    run_random(2 * DEPTH + 20, 100, 0, 1'b0);
    run_random(2 * DEPTH + 20, 0, 100, 1'b0);
    run_random(4000, 70, 70, 1'b1);
    run_random(4000, 95, 95, 1'b1);
    run_bursts(6000);

    // Reset when full, then traffic from the first cycle after it
    run_random(DEPTH + 10, 100, 0, 1'b0);
    apply_reset(1);
    run_random(50, 100, 100, 1'b0);
    run_random(DEPTH / 2, 100, 0, 1'b0);
    apply_reset(1);
    run_random(2 * DEPTH, 100, 30, 1'b0);

    // Full rate from every level, or a spread of them on deep cases
    for (int level = 0; level < DEPTH; level++) begin
      if (DEPTH <= 16 || level < 12 || level == DEPTH / 2 || level >= DEPTH - 2) begin
        pops_before = pops;
        run_sustained(level);
        if (pops - pops_before < longint'(SUSTAIN_CYCLES) - 1) begin
          $error("case %0d: %0d pops at level %0d", CASE_ID, pops - pops_before, level);
        end
      end
    end

    // Drain
    run_random(DEPTH + 10, 0, 100, 1'b0);
    step(1'b0, 1'b0, 1'b0, 1'b0);
    if (model.size() != 0) begin
      $error("case %0d: %0d entries left", CASE_ID, model.size());
    end
    $display("case %0d: DEPTH %0d WIDTH %0d, %0d pushes, %0d pops, %0d reset cycles", CASE_ID,
             DEPTH, WIDTH, pushes, pops, resets);
    o_done = 1'b1;
  end

endmodule
