// =============================================================================
// tb_ram_1p.sv : random access test of the one-port RAM wrapper
// =============================================================================

module tb_ram_1p;

  localparam int NUM_CASES = 7;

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
  tb_ram_1p_case #(
      .WORDS  (128),
      .WIDTH  (2200),
      .CASE_ID(0)
  ) u_case_128x2200 (
      .clk   (clk),
      .o_done(done[0])
  );

  tb_ram_1p_case #(
      .WORDS  (600),
      .WIDTH  (70),
      .CASE_ID(1)
  ) u_case_600x70 (
      .clk   (clk),
      .o_done(done[1])
  );

  tb_ram_1p_case #(
      .WORDS  (4096),
      .WIDTH  (39),
      .CASE_ID(2)
  ) u_case_4096x39 (
      .clk   (clk),
      .o_done(done[2])
  );

  tb_ram_1p_case #(
      .WORDS  (48),
      .WIDTH  (1024),
      .CASE_ID(3)
  ) u_case_48x1024 (
      .clk   (clk),
      .o_done(done[3])
  );

  tb_ram_1p_case #(
      .WORDS  (256),
      .WIDTH  (512),
      .CASE_ID(4)
  ) u_case_256x512 (
      .clk   (clk),
      .o_done(done[4])
  );

  tb_ram_1p_case #(
      .WORDS  (64),
      .WIDTH  (64),
      .CASE_ID(5)
  ) u_case_64x64 (
      .clk   (clk),
      .o_done(done[5])
  );

  tb_ram_1p_case #(
      .WORDS  (130),
      .WIDTH  (40),
      .CASE_ID(6)
  ) u_case_130x40 (
      .clk   (clk),
      .o_done(done[6])
  );

  // ===========================================================================
  // Verdict
  // ===========================================================================
  initial begin
    u_control.wait_for_cases();
    if (u_control.census_requested()) begin
      u_control.expect_instances("fakeram7_128x64", 37);
      u_control.expect_instances("fakeram7_256x32", 9);
      u_control.expect_instances("fakeram7_2048x39", 2);
      u_control.expect_instances("fakeram7_64x256", 4);
      u_control.expect_instances("fakeram7_256x256", 2);
    end
    u_control.finish_cases("tb_ram_1p");
  end

endmodule

// =============================================================================
// One configuration against an expected array
// =============================================================================
// Every word is written after the first reset, so the whole array is known
// from then on. Two resets in mid-run, of one and of four cycles, have a
// write or a read presented in each of their cycles. None of those must
// reach the array, and every word is read back after each reset.
module tb_ram_1p_case #(
    parameter int WORDS   = 64,
    parameter int WIDTH   = 32,
    parameter int CASE_ID = 0
) (
    input  logic clk,
    output logic o_done
);

  localparam int ADDR_W = $clog2(WORDS);
  localparam int OPS = 6000 + 4 * WORDS;
  localparam int HOT_ADDRESSES = 8;
  localparam int FIRST_RESET = 3;
  localparam int EPISODES = 2;
  localparam int EPISODE_OP[EPISODES] = '{OPS / 3, 2 * OPS / 3};
  localparam int EPISODE_CYCLES[EPISODES] = '{1, 4};

  typedef enum int {
    ACCESS_NONE,
    ACCESS_READ,
    ACCESS_WRITE
  } access_e;

  logic              rst_n;
  logic              en;
  logic              we;
  logic [ADDR_W-1:0] addr;
  logic [ WIDTH-1:0] wdata;
  logic [ WIDTH-1:0] rdata;

  mi_ram_1p #(
      .WORDS(WORDS),
      .WIDTH(WIDTH)
  ) u_dut (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_en   (en),
      .i_we   (we),
      .i_addr (addr),
      .i_wdata(wdata),
      .o_rdata(rdata)
  );

  logic [WIDTH-1:0] expected_mem   [WORDS];
  bit               written        [WORDS];
  logic             read;
  logic             read_known;
  logic [WIDTH-1:0] read_expected;
  int               reads_checked;
  int               refused_writes;

  tb_read_check #(
      .WIDTH  (WIDTH),
      .CASE_ID(CASE_ID)
  ) u_check (
      .i_clk          (clk),
      .i_read         (read),
      .i_known        (read_known),
      .i_expected     (read_expected),
      .i_data         (rdata),
      .o_reads_checked(reads_checked)
  );

  // ===========================================================================
  // One cycle of access
  // ===========================================================================
  // The access is presented at the falling edge before the edge that takes
  // it, and is lost when reset is low at that edge.
  task automatic present(input bit reset_now, input access_e access,
                         input logic [ADDR_W-1:0] address, input logic [WIDTH-1:0] data,
                         input bit idle_we);
    @(negedge clk);
    rst_n = !reset_now;
    en    = access != ACCESS_NONE;
    we    = (access == ACCESS_NONE) ? idle_we : access == ACCESS_WRITE;
    addr  = address;
    wdata = data;
    read  = access == ACCESS_READ && !reset_now;
    if (read) begin
      read_known    = written[address];
      read_expected = expected_mem[address];
    end
    if (access == ACCESS_WRITE && !reset_now) begin
      expected_mem[address] = data;
      written[address]      = 1'b1;
    end
    refused_writes += int'(access == ACCESS_WRITE && reset_now);
  endtask

  initial begin
    mi_tb_pkg::mi_tb_random              rng;
    int unsigned                         hot           [HOT_ADDRESSES];
    int unsigned                         write_percent;
    int unsigned                         read_percent;
    logic                   [ADDR_W-1:0] address;
    access_e                             access;
    int                                  episode;

    rng = new(mi_tb_pkg::run_seed() + 64'(CASE_ID) * 64'd7919);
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
    en             = 1'b0;
    we             = 1'b0;
    addr           = '0;
    wdata          = '0;
    read           = 1'b0;
    read_known     = 1'b0;
    read_expected  = '0;
    refused_writes = 0;
    episode        = 0;

    // First reset from the first edge, with writes in every cycle
    for (int c = 0; c < FIRST_RESET; c++) begin
      present(1'b1, ACCESS_WRITE, ADDR_W'(rng.below(WORDS)), WIDTH'(rng.bits(WIDTH)), 1'b0);
    end

    // Every word once
    for (int a = 0; a < WORDS; a++) begin
      present(1'b0, ACCESS_WRITE, ADDR_W'(a), WIDTH'(rng.bits(WIDTH)), 1'b0);
    end

    for (int op = 0; op < OPS; op++) begin
      // Next access
      write_percent = (op < OPS / 4) ? 60 : 35;
      read_percent  = (op < OPS / 4) ? 25 : 45;
      address       = ADDR_W'(rng.chance(30) ? hot[rng.below(HOT_ADDRESSES)] : rng.below(WORDS));
      if (rng.below(100) < write_percent) begin
        access = ACCESS_WRITE;
      end else if (rng.below(100) < read_percent * 100 / (100 - write_percent)) begin
        access = ACCESS_READ;
      end else begin
        access = ACCESS_NONE;
      end
      present(1'b0, access, address, WIDTH'(rng.bits(WIDTH)), rng.chance(50));

      // Reset with a write in most cycles, then every word read back
      if (episode < EPISODES && op == EPISODE_OP[episode]) begin
        for (int c = 0; c < EPISODE_CYCLES[episode]; c++) begin
          present(1'b1, (c == 0 || rng.chance(75)) ? ACCESS_WRITE : ACCESS_READ, ADDR_W'(rng.chance(
                  50) ? hot[rng.below(HOT_ADDRESSES)] : rng.below(WORDS)), WIDTH'(rng.bits(WIDTH)),
                  1'b0);
        end
        for (int a = 0; a < WORDS; a++) begin
          present(1'b0, ACCESS_READ, ADDR_W'(a), '0, 1'b0);
        end
        episode++;
      end
    end

    present(1'b0, ACCESS_NONE, '0, '0, 1'b0);
    @(negedge clk);
    if (reads_checked < OPS / 8 || episode != EPISODES) begin
      $error("case %0d: only %0d reads and %0d resets checked", CASE_ID, reads_checked, episode);
    end
    $display("case %0d: %0d reads checked, %0d writes refused in reset", CASE_ID, reads_checked,
             refused_writes);
    o_done = 1'b1;
  end

endmodule
