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
      .i_rst_n(1'b1),
      .i_en   (en),
      .i_we   (we),
      .i_addr (addr),
      .i_wdata(wdata),
      .o_rdata(rdata)
  );

  logic [WIDTH-1:0] expected_mem  [WORDS];
  bit               written       [WORDS];
  logic             read;
  logic             read_known;
  logic [WIDTH-1:0] read_expected;
  int               reads_checked;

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

  initial begin
    mi_tb_pkg::mi_tb_random              rng;
    int unsigned                         hot           [HOT_ADDRESSES];
    int unsigned                         write_percent;
    int unsigned                         read_percent;
    logic                   [ADDR_W-1:0] address;

    rng = new(mi_tb_pkg::run_seed() + 64'(CASE_ID) * 64'd7919);
    for (int i = 0; i < HOT_ADDRESSES; i++) begin
      hot[i] = rng.below(WORDS);
    end
    hot[0] = 0;
    hot[1] = WORDS - 1;
    for (int i = 0; i < WORDS; i++) begin
      written[i] = 1'b0;
    end

    o_done        = 1'b0;
    en            = 1'b0;
    we            = 1'b0;
    addr          = '0;
    wdata         = '0;
    read          = 1'b0;
    read_known    = 1'b0;
    read_expected = '0;

    for (int op = 0; op < OPS; op++) begin
      @(negedge clk);

      // Next access
      write_percent = (op < OPS / 4) ? 60 : 35;
      read_percent  = (op < OPS / 4) ? 25 : 45;
      address       = ADDR_W'(rng.chance(30) ? hot[rng.below(HOT_ADDRESSES)] : rng.below(WORDS));
      addr          = address;
      wdata         = WIDTH'(rng.bits(WIDTH));
      read          = 1'b0;
      if (rng.below(100) < write_percent) begin
        en                    = 1'b1;
        we                    = 1'b1;
        expected_mem[address] = wdata;
        written[address]      = 1'b1;
      end else if (rng.below(100) < read_percent * 100 / (100 - write_percent)) begin
        en            = 1'b1;
        we            = 1'b0;
        read          = 1'b1;
        read_known    = written[address];
        read_expected = expected_mem[address];
      end else begin
        en = 1'b0;
        we = rng.chance(50);
      end
    end

    @(negedge clk);
    en   = 1'b0;
    read = 1'b0;
    if (reads_checked < OPS / 8) begin
      $error("case %0d: only %0d reads checked", CASE_ID, reads_checked);
    end
    o_done = 1'b1;
  end

endmodule
