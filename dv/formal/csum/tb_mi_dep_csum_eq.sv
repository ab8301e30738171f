// =============================================================================
// tb_mi_dep_csum_eq.sv : random run of the checksum mutant miter
// =============================================================================

module tb_mi_dep_csum_eq;

  import mi_pkg::*;
  import mi_dep_pkg::*;
  import mi_tb_pkg::*;

  localparam int RUN_CYCLES = 20000;

  logic clk;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  window_t                                window;
  dep_hdr_t [    NUM_INST-1:0]            hdr;
  logic     [  HALF_IDX_W-1:0]            shim_half;
  logic     [     WORDS_W-1:0]            ins_words;
  logic     [MD_MAX_WORDS-1:0][31:0]      md;
  logic                                   strip;
  logic     [  HALF_POS_W-1:0]            block_end;
  logic     [      HALF_W-1:0]            body_sum;
  window_t                                edited;

  mi_dep_csum_eq u_eq (
      .i_clk      (clk),
      .i_window   (window),
      .i_hdr      (hdr),
      .i_shim_half(shim_half),
      .i_ins_words(ins_words),
      .i_md       (md),
      .i_strip    (strip),
      .i_block_end(block_end),
      .i_body_sum (body_sum),
      .i_edited   (edited)
  );

  // ===========================================================================
  // Random headers over a random window
  // ===========================================================================
  // Each instance is none, IPv4, IPv6, UDP or TCP at a random half, and the
  // edited window differs from the received one in a few halves.
  mi_tb_random rng;

  initial begin
    longint unsigned seed;
    seed = run_seed();
    rng  = new(seed);

    for (int cycle = 0; cycle < RUN_CYCLES; cycle++) begin
      window    = window_t'(rng.bits($bits(window_t)));
      shim_half = HALF_IDX_W'(rng.next());
      ins_words = WORDS_W'(rng.below(MD_MAX_WORDS + 1));
      md        = ($bits(md))'(rng.bits($bits(md)));
      strip     = rng.chance(30);
      block_end = HALF_POS_W'(rng.below(WIN_HALVES + 1));
      body_sum  = HALF_W'(rng.next());
      for (int i = 0; i < NUM_INST; i++) begin
        hdr[i] = '0;
        hdr[i].half = HALF_IDX_W'(rng.next());
        case (rng.below(5))
          0: hdr[i].ipv4 = 1'b1;
          1: hdr[i].ipv6 = 1'b1;
          2: hdr[i].udp = 1'b1;
          3: hdr[i].tcp = 1'b1;
          default: begin
          end
        endcase
        if (hdr[i].ipv4) begin
          window[{hdr[i].half, 1'b0}][3:0] = 4'(5 + rng.below(11));
        end
      end
      edited = window;
      for (int k = 0; k < 8; k++) begin
        edited[rng.below(WIN_BYTES)] = 8'(rng.next());
      end
      @(negedge clk);
    end

    $display("tb_mi_dep_csum_eq: %0d cycles compared", RUN_CYCLES);
    $display("TEST PASSED");
    $finish;
  end

endmodule
