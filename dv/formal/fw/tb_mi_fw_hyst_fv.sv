// =============================================================================
// tb_mi_fw_hyst_fv.sv : random run of the hysteresis proof harness
// =============================================================================

module tb_mi_fw_hyst_fv;

  import mi_pkg::*;
  import mi_fw_pkg::*;
  import mi_tb_pkg::*;

  localparam int TABLE_WORDS = 3;
  localparam int TRACKED = 4;
  localparam int HOT_QUEUES = 6;
  localparam int RUN_CYCLES = 200000;
  localparam int MIN_CROSSINGS = 5000;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  fw_access_e                         kind;
  logic       [      QID_W-1:0]       queue;
  logic       [FW_THRESH_W-1:0]       latency;
  logic       [    DEPTH_W-1:0]       depth;
  logic       [TABLE_WORDS-1:0][31:0] wdata;

  // ===========================================================================
  // One harness per tracked queue, all on the same traffic
  // ===========================================================================
  logic       [    TRACKED-1:0]       crossed;

  for (genvar t = 0; t < TRACKED; t++) begin : g_track
    mi_fw_hyst_fv u_fv (
        .i_clk    (clk),
        .i_rst_n  (rst_n),
        .i_kind   (kind),
        .i_queue  (queue),
        .i_latency(latency),
        .i_depth  (depth),
        .i_wdata  (wdata),
        .i_track  (QID_W'(t))
    );
    assign crossed[t] = u_fv.expect_r && (u_fv.up || u_fv.down);
  end

  // ===========================================================================
  // Traffic
  // ===========================================================================
  // Thresholds and metrics come from a few small values, so entries cross
  // often in both directions.
  mi_tb_random rng;
  int unsigned crossings;
  int unsigned resets;

  function automatic logic [FW_THRESH_W-1:0] small_value();
    return FW_THRESH_W'(rng.below(8));
  endfunction

  initial begin
    longint unsigned seed;
    seed      = run_seed();
    rng       = new(seed);
    crossings = 0;
    resets    = 0;
    rst_n     = 1'b0;
    kind      = FW_ACC_NONE;
    queue     = '0;
    latency   = '0;
    depth     = '0;
    wdata     = '0;
    @(negedge clk);
    rst_n = 1'b1;

    for (int cycle = 0; cycle < RUN_CYCLES; cycle++) begin
      logic [FW_THRESH_W-1:0] high;
      logic [FW_THRESH_W-1:0] low;
      @(negedge clk);
      crossings += $countones(crossed);

      queue                = QID_W'(rng.below(HOT_QUEUES));
      latency              = rng.chance(5) ? FW_THRESH_W'(rng.next()) : small_value();
      depth                = rng.chance(5) ? DEPTH_W'(rng.next()) : DEPTH_W'(rng.below(8));
      high                 = rng.chance(5) ? FW_THRESH_W'(rng.next()) : small_value();
      low                  = rng.chance(5) ? FW_THRESH_W'(rng.next()) : small_value();
      wdata                = '0;
      wdata[0]             = high[31:0];
      wdata[1]             = low[31:0];
      wdata[2][FWQ_HIGH32] = high[32];
      wdata[2][FWQ_LOW32]  = low[32];
      wdata[2][FWQ_DEPTH]  = rng.chance(50);
      wdata[2][FWQ_ENABLE] = rng.chance(85);
      wdata[2][FWQ_STATE]  = rng.chance(50);

      case (rng.below(
          10
      ))
        0:       kind = FW_ACC_NONE;
        1:       kind = FW_ACC_READ;
        2:       kind = FW_ACC_WRITE;
        default: kind = FW_ACC_FRAME;
      endcase

      if (rng.below(20000) == 0) begin
        rst_n = 1'b0;
        resets++;
      end else begin
        rst_n = 1'b1;
      end
    end

    $display("tb_mi_fw_hyst_fv: %0d crossings on tracked queues, %0d resets", crossings, resets);
    if (crossings < MIN_CROSSINGS) begin
      $display("ERROR: only %0d crossings", crossings);
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
