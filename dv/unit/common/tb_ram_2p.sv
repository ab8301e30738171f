// =============================================================================
// tb_ram_2p.sv : random access test of the two-port RAM wrapper
// =============================================================================

module tb_ram_2p;

  localparam int NUM_CASES = 9;

  logic                 clk;
  logic [NUM_CASES-1:0] done;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  tb_case_control #(
      .NUM_CASES  (NUM_CASES),
      .CYCLE_LIMIT(200_000)
  ) u_control (
      .i_clk (clk),
      .i_done(done)
  );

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

  tb_ram_2p_case #(
      .WORDS       (2500),
      .WIDTH       (72),
      .INPUT_STAGE (1'b1),
      .OUTPUT_STAGE(1'b1),
      .CASE_ID     (7)
  ) u_case_2500x72_both_stages (
      .clk   (clk),
      .o_done(done[7])
  );

  tb_ram_2p_case #(
      .WORDS       (64),
      .WIDTH       (100),
      .OUTPUT_STAGE(1'b1),
      .CASE_ID     (8)
  ) u_case_64x100_output_stage (
      .clk   (clk),
      .o_done(done[8])
  );

  // ===========================================================================
  // Verdict
  // ===========================================================================
  initial begin
    u_control.wait_for_cases();
    if (u_control.census_requested()) begin
      u_control.expect_instances("fakeregfile_128x64", 99);
      u_control.expect_instances("fakeregfile_64x64", 4);
      u_control.expect_instances("fakeregfile_32x46", 5);
    end
    u_control.finish_cases("tb_ram_2p");
  end

endmodule

// =============================================================================
// One configuration against an expected array
// =============================================================================
// Every word is written after the first reset, so the whole array is known
// from then on. Two resets in mid-run, of one and of four cycles, have writes
// and reads presented in each of their cycles and in the cycle before them.
// None of those must reach the array, and every word is read back after each
// reset.
module tb_ram_2p_case #(
    parameter int WORDS        = 64,
    parameter int WIDTH        = 32,
    parameter bit INPUT_STAGE  = 1'b0,
    parameter bit OUTPUT_STAGE = 1'b0,
    parameter int CASE_ID      = 0
) (
    input  logic clk,
    output logic o_done
);

  localparam int ADDR_W = $clog2(WORDS);
  localparam int OPS = 6000 + 4 * WORDS;
  localparam int HOT_ADDRESSES = 8;
  localparam int LAG = 1 + int'(INPUT_STAGE) + int'(OUTPUT_STAGE);
  localparam int FIRST_RESET = 3;
  localparam int EPISODES = 2;
  localparam int EPISODE_OP[EPISODES] = '{OPS / 3, 2 * OPS / 3};
  localparam int EPISODE_CYCLES[EPISODES] = '{1, 4};

  logic              rst_n;
  logic              rd_en;
  logic [ADDR_W-1:0] rd_addr;
  logic [ WIDTH-1:0] rd_data;
  logic              wr_en;
  logic [ADDR_W-1:0] wr_addr;
  logic [ WIDTH-1:0] wr_data;

  mi_ram_2p #(
      .WORDS       (WORDS),
      .WIDTH       (WIDTH),
      .INPUT_STAGE (INPUT_STAGE),
      .OUTPUT_STAGE(OUTPUT_STAGE)
  ) u_dut (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_rd_en  (rd_en),
      .i_rd_addr(rd_addr),
      .o_rd_data(rd_data),
      .i_wr_en  (wr_en),
      .i_wr_addr(wr_addr),
      .i_wr_data(wr_data)
  );

  logic [WIDTH-1:0] expected_mem   [WORDS];
  bit               written        [WORDS];
  logic             read;
  logic             read_known;
  logic [WIDTH-1:0] read_expected;
  int               reads_checked;
  int               collisions;
  int               refused_writes;

  tb_read_check #(
      .WIDTH  (WIDTH),
      .LAG    (LAG),
      .CASE_ID(CASE_ID)
  ) u_check (
      .i_clk          (clk),
      .i_read         (read),
      .i_known        (read_known),
      .i_expected     (read_expected),
      .i_data         (rd_data),
      .o_reads_checked(reads_checked)
  );

  // ===========================================================================
  // One cycle of accesses
  // ===========================================================================
  // The accesses are presented at the falling edge before the edge that takes
  // them. A staged access reaches the array one edge later, so it is lost
  // when reset is low at either edge. The read samples the array before a
  // write of the same cycle.
  task automatic present(input bit reset_now, input bit reset_next, input bit read_access,
                         input logic [ADDR_W-1:0] read_address, input bit write_access,
                         input logic [ADDR_W-1:0] write_address, input logic [WIDTH-1:0] data);
    bit lands;
    @(negedge clk);
    lands   = !reset_now && !(INPUT_STAGE && reset_next);
    rst_n   = !reset_now;
    rd_en   = read_access;
    rd_addr = read_address;
    wr_en   = write_access;
    wr_addr = write_address;
    wr_data = data;
    read    = read_access && lands;
    if (read) begin
      read_known    = written[read_address];
      read_expected = expected_mem[read_address];
    end
    if (write_access && lands) begin
      collisions += int'(read && read_known && read_address == write_address);
      expected_mem[write_address] = data;
      written[write_address]      = 1'b1;
    end
    refused_writes += int'(write_access && !lands);
  endtask

  initial begin
    mi_tb_pkg::mi_tb_random              rng;
    int unsigned                         hot           [HOT_ADDRESSES];
    logic                   [ADDR_W-1:0] read_address;
    logic                   [ADDR_W-1:0] write_address;
    bit                                  reset_next;
    int                                  episode;

    rng = new(mi_tb_pkg::run_seed() + 64'(CASE_ID) * 64'd104729);
    for (int i = 0; i < HOT_ADDRESSES; i++) begin
      hot[i] = rng.below(WORDS);
    end
    hot[0] = 0;
    hot[1] = WORDS - 1;
    for (int i = 0; i < WORDS; i++) begin
      written[i] = 1'b0;
    end

    o_done         = 1'b0;
    rst_n          = 1'b0;
    rd_en          = 1'b0;
    rd_addr        = '0;
    wr_en          = 1'b0;
    wr_addr        = '0;
    wr_data        = '0;
    read           = 1'b0;
    read_known     = 1'b0;
    read_expected  = '0;
    collisions     = 0;
    refused_writes = 0;
    episode        = 0;

    // First reset from the first edge, with accesses in every cycle
    for (int c = 0; c < FIRST_RESET; c++) begin
      present(1'b1, c < FIRST_RESET - 1, rng.chance(50), ADDR_W'(rng.below(WORDS)), 1'b1,
              ADDR_W'(rng.below(WORDS)), WIDTH'(rng.bits(WIDTH)));
    end

    // Every word once
    for (int a = 0; a < WORDS; a++) begin
      present(1'b0, 1'b0, rng.chance(30), ADDR_W'(rng.below(WORDS)), 1'b1, ADDR_W'(a),
              WIDTH'(rng.bits(WIDTH)));
    end

    for (int op = 0; op < OPS; op++) begin
      // Next cycle, read before write
      reset_next    = episode < EPISODES && op == EPISODE_OP[episode] - 1;
      write_address = ADDR_W'(rng.chance(30) ? hot[rng.below(HOT_ADDRESSES)] : rng.below(WORDS));
      read_address  = rng.chance(25) ? write_address : ADDR_W'(rng.below(WORDS));
      present(1'b0, reset_next, reset_next || rng.chance((op < OPS / 4) ? 30 : 60), read_address,
              reset_next || rng.chance((op < OPS / 4) ? 80 : 50), write_address, WIDTH'(rng.bits(
              WIDTH)));

      // Reset with a write in each cycle, then every word read back
      if (reset_next) begin
        for (int c = 0; c < EPISODE_CYCLES[episode]; c++) begin
          present(1'b1, c < EPISODE_CYCLES[episode] - 1, rng.chance(50), ADDR_W'(rng.below(WORDS)),
                  1'b1, ADDR_W'(rng.chance(50) ? hot[rng.below(HOT_ADDRESSES)] : rng.below(WORDS)),
                  WIDTH'(rng.bits(WIDTH)));
        end
        for (int a = 0; a < WORDS; a++) begin
          present(1'b0, 1'b0, 1'b1, ADDR_W'(a), 1'b0, '0, '0);
        end
        episode++;
      end
    end

    present(1'b0, 1'b0, 1'b0, '0, 1'b0, '0, '0);
    repeat (LAG) @(negedge clk);
    if (reads_checked < OPS / 8 || collisions < OPS / 100 || episode != EPISODES) begin
      $error("case %0d: only %0d reads, %0d collisions and %0d resets checked", CASE_ID,
             reads_checked, collisions, episode);
    end
    $display("case %0d: %0d reads checked, %0d writes refused in reset", CASE_ID, reads_checked,
             refused_writes);
    o_done = 1'b1;
  end

endmodule
