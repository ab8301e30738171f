// =============================================================================
// tb_mi_credit_fv.sv : random run of the credit proof harness
// =============================================================================

module tb_mi_credit_fv;

  import mi_pkg::*;
  import mi_tb_pkg::*;

  localparam int RUN_CYCLES = 200000;
  localparam int MIN_FULL = 200;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  logic                   s_tvalid;
  logic      [DATA_W-1:0] s_tdata;
  logic      [KEEP_W-1:0] s_tkeep;
  logic                   s_tlast;
  logic                   s_sof;
  sideband_t              s_sb;
  rb_req_t                rb_req;
  logic                   sweep_active;
  logic                   maint_valid;
  maint_t                 maint;
  logic                   maint_long;
  logic                   dl_pop_ready;
  logic                   hrf_pop_ready;

  mi_credit_fv u_fv (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_s_tvalid     (s_tvalid),
      .i_s_tdata      (s_tdata),
      .i_s_tkeep      (s_tkeep),
      .i_s_tlast      (s_tlast),
      .i_s_sof        (s_sof),
      .i_s_sb         (s_sb),
      .i_rb_req       (rb_req),
      .i_sweep_active (sweep_active),
      .i_maint_valid  (maint_valid),
      .i_maint        (maint),
      .i_maint_long   (maint_long),
      .i_dl_pop_ready (dl_pop_ready),
      .i_hrf_pop_ready(hrf_pop_ready)
  );

  // ===========================================================================
  // Traffic
  // ===========================================================================
  // Frames of one to four beats at the input, with aborts, empty beats and
  // long output stalls, so both FIFOs fill to their credit limit.
  mi_tb_random rng;
  int unsigned dl_full;
  int unsigned hrf_full;
  int unsigned frames;
  int unsigned resets;
  int          in_density;
  int          dl_density;
  int          hrf_density;
  int          maint_density;
  int unsigned beats_left;
  int unsigned sweep_left;

  initial begin
    longint unsigned seed;
    seed          = run_seed();
    rng           = new(seed);
    dl_full       = 0;
    hrf_full      = 0;
    frames        = 0;
    resets        = 0;
    in_density    = 90;
    dl_density    = 50;
    hrf_density   = 50;
    maint_density = 5;
    beats_left    = 0;
    sweep_left    = 20;
    rst_n         = 1'b0;
    s_tvalid      = 1'b0;
    s_tdata       = '0;
    s_tkeep       = '1;
    s_tlast       = 1'b0;
    s_sof         = 1'b0;
    s_sb          = '0;
    rb_req        = '0;
    sweep_active  = 1'b0;
    maint_valid   = 1'b0;
    maint         = '0;
    maint_long    = 1'b0;
    dl_pop_ready  = 1'b0;
    hrf_pop_ready = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;

    for (int cycle = 0; cycle < RUN_CYCLES; cycle++) begin
      @(negedge clk);
      if (32'(u_fv.dl_used) >= DL_BEATS - 4) begin
        dl_full++;
      end
      if (32'(u_fv.hrf_used) + u_fv.hp_count >= HRF_DEPTH - 1) begin
        hrf_full++;
      end

      if (rng.chance(1)) begin
        in_density    = 20 + int'(rng.below(81));
        dl_density    = int'(rng.below(101));
        hrf_density   = int'(rng.below(101));
        maint_density = int'(rng.below(20));
      end

      // A beat offered and not taken is held, as the port requires
      if (!(s_tvalid && !u_fv.s_tready)) begin
        s_tvalid = rng.chance(in_density);
        s_tdata  = DATA_W'(rng.next());
        s_sb     = sideband_t'(rng.bits($bits(sideband_t)));
        s_tkeep  = rng.chance(3) ? '0 : '1;
        s_sof    = (beats_left == 0) || rng.chance(2);
        if (s_sof) begin
          beats_left = 1 + rng.below(4);
        end
        s_tlast = (beats_left == 1);
        if (s_tvalid) begin
          beats_left--;
        end
      end

      if (sweep_left != 0) begin
        sweep_left--;
      end
      sweep_active = (sweep_left != 0);

      // Maintenance waits for the end of the sweep and is held until taken,
      // as mi_csr offers it
      if (!(maint_valid && !u_fv.maint_ready)) begin
        maint_valid = rng.chance(maint_density);
        maint       = maint_t'(rng.bits($bits(maint_t)));
        maint_long  = rng.chance(30);
      end
      if (sweep_active) begin
        maint_valid = 1'b0;
      end

      dl_pop_ready  = rng.chance(dl_density);
      hrf_pop_ready = rng.chance(hrf_density);

      if (rng.below(20000) == 0) begin
        rst_n       = 1'b0;
        s_tvalid    = 1'b0;
        maint_valid = 1'b0;
        beats_left  = 0;
        sweep_left  = 1 + rng.below(40);
        resets++;
      end else begin
        rst_n = 1'b1;
      end

      #1;
      if (rst_n && u_fv.hrf_push) begin
        frames++;
      end
    end

    $display(
        "tb_mi_credit_fv: %0d frames, %0d cycles near a full delay line, %0d at the credit limit, %0d resets",
        frames, dl_full, hrf_full, resets);
    if (dl_full < MIN_FULL || hrf_full < MIN_FULL) begin
      $display("ERROR: the FIFOs did not reach their limits often enough");
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
