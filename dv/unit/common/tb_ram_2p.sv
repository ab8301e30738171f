// =============================================================================
// tb_ram_2p.sv : random access test of the two-port RAM wrapper
// =============================================================================

module tb_ram_2p;

  localparam int NUM_CASES = 7;

  logic                        clk;
  logic        [NUM_CASES-1:0] done;
  int unsigned                 cycle;
  int unsigned                 cycle_limit;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ===========================================================================
  // Watchdog
  // ===========================================================================
  initial cycle_limit = mi_tb_pkg::max_cycles(200_000);

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > cycle_limit) begin
      $fatal(1, "watchdog: no completion after %0d cycles", cycle);
    end
  end

  // ===========================================================================
  // Cases
  // ===========================================================================
  tb_ram_2p_case #(
      .WORDS  (300),
      .WIDTH  (50),
      .CASE_ID(0)
  ) u_case_300x50 (
      .clk   (clk),
      .o_done(done[0])
  );

  tb_ram_2p_case #(
      .WORDS  (32),
      .WIDTH  (200),
      .CASE_ID(1)
  ) u_case_32x200 (
      .clk   (clk),
      .o_done(done[1])
  );

  tb_ram_2p_case #(
      .WORDS  (64),
      .WIDTH  (100),
      .CASE_ID(2)
  ) u_case_64x100 (
      .clk   (clk),
      .o_done(done[2])
  );

  tb_ram_2p_case #(
      .WORDS  (100),
      .WIDTH  (40),
      .CASE_ID(3)
  ) u_case_100x40 (
      .clk   (clk),
      .o_done(done[3])
  );

  tb_ram_2p_case #(
      .WORDS  (1024),
      .WIDTH  (72),
      .CASE_ID(4)
  ) u_case_1024x72 (
      .clk   (clk),
      .o_done(done[4])
  );

  tb_ram_2p_case #(
      .WORDS      (2500),
      .WIDTH      (72),
      .INPUT_STAGE(1'b1),
      .CASE_ID    (5)
  ) u_case_2500x72_staged (
      .clk   (clk),
      .o_done(done[5])
  );

  tb_ram_2p_case #(
      .WORDS      (100),
      .WIDTH      (40),
      .INPUT_STAGE(1'b1),
      .CASE_ID    (6)
  ) u_case_100x40_staged (
      .clk   (clk),
      .o_done(done[6])
  );

  // ===========================================================================
  // Macro census and verdict
  // ===========================================================================
  task automatic expect_instances(input string name, input int expected);
`ifdef MI_ASAP7_MACROS
    if (mi_macro_model_pkg::instance_count(name) != expected) begin
      $error("%s: %0d instances, expected %0d", name, mi_macro_model_pkg::instance_count(name),
             expected);
    end
`else
    if (expected < 0) begin
      $error("%s: bad expectation", name);
    end
`endif
  endtask

  initial begin
    @(negedge clk);
    wait (&done);
    if ($test$plusargs("macros")) begin
`ifndef MI_ASAP7_MACROS
      $fatal(1, "+macros given to a build without MI_ASAP7_MACROS");
`endif
      expect_instances("fakeregfile_128x64", 59);
      expect_instances("fakeregfile_64x64", 2);
      expect_instances("fakeregfile_32x46", 5);
    end
    $display("tb_ram_2p: %0d cases done in %0d cycles", NUM_CASES, cycle);
    $display("TEST PASSED");
    $finish;
  end

endmodule

// =============================================================================
// One configuration against an expected array
// =============================================================================
module tb_ram_2p_case #(
    parameter int WORDS       = 64,
    parameter int WIDTH       = 32,
    parameter bit INPUT_STAGE = 1'b0,
    parameter int CASE_ID     = 0
) (
    input  logic clk,
    output logic o_done
);

  localparam int ADDR_W = $clog2(WORDS);
  localparam int OPS = 6000 + 4 * WORDS;
  localparam int HOT_ADDRESSES = 8;
  localparam int LAG = INPUT_STAGE ? 2 : 1;

  logic              rd_en;
  logic [ADDR_W-1:0] rd_addr;
  logic [ WIDTH-1:0] rd_data;
  logic              wr_en;
  logic [ADDR_W-1:0] wr_addr;
  logic [ WIDTH-1:0] wr_data;

  mi_ram_2p #(
      .WORDS      (WORDS),
      .WIDTH      (WIDTH),
      .INPUT_STAGE(INPUT_STAGE)
  ) u_dut (
      .i_clk    (clk),
      .i_rd_en  (rd_en),
      .i_rd_addr(rd_addr),
      .o_rd_data(rd_data),
      .i_wr_en  (wr_en),
      .i_wr_addr(wr_addr),
      .i_wr_data(wr_data)
  );

  logic [WIDTH-1:0] expected_mem[WORDS];
  bit               written     [WORDS];

  initial begin
    mi_tb_pkg::mi_tb_random              rng;
    int unsigned                         hot           [HOT_ADDRESSES];
    logic                   [ADDR_W-1:0] read_address;
    logic                   [ADDR_W-1:0] write_address;
    bit                                  was_read      [          LAG];
    bit                                  known         [          LAG];
    logic                   [ WIDTH-1:0] expected      [          LAG];
    bit                                  have_value;
    logic                   [ WIDTH-1:0] last_value;
    int                                  reads_checked;
    int                                  collisions;

    rng = new(mi_tb_pkg::run_seed() + 64'(CASE_ID) * 64'd104729);
    for (int i = 0; i < HOT_ADDRESSES; i++) begin
      hot[i] = rng.below(WORDS);
    end
    hot[0] = 0;
    hot[1] = WORDS - 1;
    for (int i = 0; i < WORDS; i++) begin
      written[i] = 1'b0;
    end

    o_done  = 1'b0;
    rd_en   = 1'b0;
    rd_addr = '0;
    wr_en   = 1'b0;
    wr_addr = '0;
    wr_data = '0;
    for (int i = 0; i < LAG; i++) begin
      was_read[i] = 1'b0;
      known[i]    = 1'b0;
      expected[i] = '0;
    end
    have_value    = 1'b0;
    last_value    = '0;
    reads_checked = 0;
    collisions    = 0;

    for (int op = 0; op < OPS; op++) begin
      @(negedge clk);

      // Check the read of LAG cycles ago
      if (was_read[LAG-1]) begin
        if (known[LAG-1] && rd_data !== expected[LAG-1]) begin
          $error("case %0d op %0d: read data %h, expected %h", CASE_ID, op, rd_data,
                 expected[LAG-1]);
        end
        reads_checked += int'(known[LAG-1]);
        have_value = 1'b1;
        last_value = rd_data;
      end else if (have_value && rd_data !== last_value) begin
        $error("case %0d op %0d: read data changed without a read", CASE_ID, op);
      end
      for (int i = LAG - 1; i > 0; i--) begin
        was_read[i] = was_read[i-1];
        known[i]    = known[i-1];
        expected[i] = expected[i-1];
      end

      // Next cycle, read before write
      write_address = ADDR_W'(rng.chance(30) ? hot[rng.below(HOT_ADDRESSES)] : rng.below(WORDS));
      read_address  = rng.chance(25) ? write_address : ADDR_W'(rng.below(WORDS));
      rd_en         = rng.chance((op < OPS / 4) ? 30 : 60);
      wr_en         = rng.chance((op < OPS / 4) ? 80 : 50);
      rd_addr       = read_address;
      wr_addr       = write_address;
      wr_data       = WIDTH'(rng.bits(WIDTH));
      was_read[0]   = rd_en;
      if (rd_en) begin
        known[0]    = written[read_address];
        expected[0] = expected_mem[read_address];
      end
      if (wr_en) begin
        expected_mem[write_address] = wr_data;
        written[write_address]      = 1'b1;
      end
      collisions += int'(rd_en && wr_en && read_address == write_address && known[0]);
    end

    @(negedge clk);
    rd_en = 1'b0;
    wr_en = 1'b0;
    if (reads_checked < OPS / 8 || collisions < OPS / 100) begin
      $error("case %0d: only %0d reads and %0d collisions checked", CASE_ID, reads_checked,
             collisions);
    end
    o_done = 1'b1;
  end

endmodule
