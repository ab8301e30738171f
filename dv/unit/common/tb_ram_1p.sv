// =============================================================================
// tb_ram_1p.sv : random access test of the one-port RAM wrapper
// =============================================================================

module tb_ram_1p;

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
      expect_instances("fakeram7_128x64", 37);
      expect_instances("fakeram7_256x32", 9);
      expect_instances("fakeram7_2048x39", 2);
      expect_instances("fakeram7_64x256", 4);
      expect_instances("fakeram7_256x256", 2);
    end
    $display("tb_ram_1p: %0d cases done in %0d cycles", NUM_CASES, cycle);
    $display("TEST PASSED");
    $finish;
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
      .i_en   (en),
      .i_we   (we),
      .i_addr (addr),
      .i_wdata(wdata),
      .o_rdata(rdata)
  );

  logic [WIDTH-1:0] expected_mem[WORDS];
  bit               written     [WORDS];

  initial begin
    mi_tb_pkg::mi_tb_random              rng;
    int unsigned                         hot           [HOT_ADDRESSES];
    int unsigned                         write_percent;
    int unsigned                         read_percent;
    logic                   [ADDR_W-1:0] address;
    bit                                  last_was_read;
    bit                                  last_known;
    bit                                  have_value;
    logic                   [ WIDTH-1:0] last_expected;
    logic                   [ WIDTH-1:0] last_value;
    int                                  reads_checked;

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
    last_was_read = 1'b0;
    last_known    = 1'b0;
    have_value    = 1'b0;
    last_expected = '0;
    last_value    = '0;
    reads_checked = 0;

    for (int op = 0; op < OPS; op++) begin
      @(negedge clk);

      // Check the previous access
      if (last_was_read) begin
        if (last_known && rdata !== last_expected) begin
          $error("case %0d op %0d: read data %h, expected %h", CASE_ID, op, rdata, last_expected);
        end
        reads_checked += int'(last_known);
        have_value = 1'b1;
        last_value = rdata;
      end else if (have_value && rdata !== last_value) begin
        $error("case %0d op %0d: read data changed without a read", CASE_ID, op);
      end

      // Next access
      write_percent = (op < OPS / 4) ? 60 : 35;
      read_percent  = (op < OPS / 4) ? 25 : 45;
      address       = ADDR_W'(rng.chance(30) ? hot[rng.below(HOT_ADDRESSES)] : rng.below(WORDS));
      addr          = address;
      wdata         = WIDTH'(rng.bits(WIDTH));
      last_was_read = 1'b0;
      if (rng.below(100) < write_percent) begin
        en                    = 1'b1;
        we                    = 1'b1;
        expected_mem[address] = wdata;
        written[address]      = 1'b1;
      end else if (rng.below(100) < read_percent * 100 / (100 - write_percent)) begin
        en            = 1'b1;
        we            = 1'b0;
        last_was_read = 1'b1;
        last_known    = written[address];
        last_expected = expected_mem[address];
      end else begin
        en = 1'b0;
        we = rng.chance(50);
      end
    end

    @(negedge clk);
    en = 1'b0;
    if (reads_checked < OPS / 8) begin
      $error("case %0d: only %0d reads checked", CASE_ID, reads_checked);
    end
    o_done = 1'b1;
  end

endmodule
