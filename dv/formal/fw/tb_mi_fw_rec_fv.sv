// =============================================================================
// tb_mi_fw_rec_fv.sv : random run of the flow record proof harness
// =============================================================================

module tb_mi_fw_rec_fv;

  import mi_pkg::*;
  import mi_fw_pkg::*;
  import mi_tb_pkg::*;

  localparam int RECORDS = 8;
  localparam int SIG_W = 2;
  localparam int BUCKET_W = 2;
  localparam int STAMP_W = 3;
  localparam int IDX_W = $clog2(RECORDS);
  localparam int REC_W = 2 + SIG_W + 2 * BUCKET_W + STAMP_W;
  localparam int RUN_CYCLES = 200000;
  localparam int MIN_FORWARDS = 10000;
  localparam int MIN_REPORTS = 10000;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  fw_access_e                kind;
  logic       [   IDX_W-1:0] index;
  logic       [   SIG_W-1:0] signature;
  logic       [BUCKET_W-1:0] lat_bucket;
  logic       [BUCKET_W-1:0] depth_bucket;
  logic       [ STAMP_W-1:0] stamp;
  logic       [   REC_W-1:0] wdata;
  logic       [BUCKET_W-1:0] lat_delta;
  logic       [BUCKET_W-1:0] depth_delta;
  logic       [ STAMP_W-1:0] refresh;

  mi_fw_rec_fv #(
      .RECORDS (RECORDS),
      .SIG_W   (SIG_W),
      .BUCKET_W(BUCKET_W),
      .STAMP_W (STAMP_W)
  ) u_fv (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_kind        (kind),
      .i_index       (index),
      .i_signature   (signature),
      .i_lat_bucket  (lat_bucket),
      .i_depth_bucket(depth_bucket),
      .i_stamp       (stamp),
      .i_wdata       (wdata),
      .i_lat_delta   (lat_delta),
      .i_depth_delta (depth_delta),
      .i_refresh     (refresh)
  );

  // ===========================================================================
  // Traffic within the harness assumptions
  // ===========================================================================
  mi_tb_random rng;
  int unsigned checks;
  int unsigned forwards;
  int unsigned reports;
  int unsigned resets;
  int unsigned kinds    [5];
  int          density;
  int          hot;

  function automatic fw_access_e pick_kind();
    int unsigned roll;
    roll = rng.below(100);
    if (roll < 70) begin
      return FW_ACC_FRAME;
    end else if (roll < 80) begin
      return FW_ACC_READ;
    end else if (roll < 90) begin
      return FW_ACC_WRITE;
    end
    return FW_ACC_SCRUB;
  endfunction

  initial begin
    longint unsigned seed;
    seed         = run_seed();
    rng          = new(seed);
    checks       = 0;
    forwards     = 0;
    reports      = 0;
    resets       = 0;
    kinds        = '{default: 0};
    density      = 80;
    hot          = 2;
    rst_n        = 1'b0;
    kind         = FW_ACC_NONE;
    index        = '0;
    signature    = '0;
    lat_bucket   = '0;
    depth_bucket = '0;
    stamp        = '0;
    wdata        = '0;
    lat_delta    = '0;
    depth_delta  = '0;
    refresh      = '0;
    @(negedge clk);
    rst_n = 1'b1;

    for (int cycle = 0; cycle < RUN_CYCLES; cycle++) begin
      @(negedge clk);
      if (u_fv.checked) begin
        checks++;
        kinds[int'(u_fv.exec_kind)]++;
        if (u_fv.u_dut.exec_r.forward) begin
          forwards++;
        end
        if (u_fv.out_reasons != '0) begin
          reports++;
        end
      end

      // Few hot records, so accesses meet in the pipeline
      if (rng.chance(1)) begin
        density     = 20 + int'(rng.below(81));
        hot         = 1 + int'(rng.below(RECORDS));
        lat_delta   = BUCKET_W'(rng.next());
        depth_delta = BUCKET_W'(rng.next());
        refresh     = STAMP_W'(rng.next());
      end

      signature    = SIG_W'(rng.below(2));
      lat_bucket   = BUCKET_W'(rng.next());
      depth_bucket = BUCKET_W'(rng.next());
      wdata        = REC_W'(rng.next());
      if (rng.chance(30)) begin
        stamp = stamp + 1'b1;
      end

      if (rng.below(5000) == 0) begin
        rst_n = 1'b0;
        kind  = FW_ACC_NONE;
        resets++;
      end else begin
        rst_n = 1'b1;
        kind  = (u_fv.ready_r && rng.chance(density)) ? pick_kind() : FW_ACC_NONE;
        index = IDX_W'(rng.below(hot));
      end
    end

    $display("tb_mi_fw_rec_fv: %0d accesses (frame %0d, read %0d, write %0d, scrub %0d)", checks,
             kinds[FW_ACC_FRAME], kinds[FW_ACC_READ], kinds[FW_ACC_WRITE], kinds[FW_ACC_SCRUB]);
    $display("tb_mi_fw_rec_fv: %0d forwarded, %0d with reasons, %0d resets", forwards, reports,
             resets);
    if (forwards < MIN_FORWARDS || reports < MIN_REPORTS) begin
      $display("ERROR: too few forwarded accesses or reasons");
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
