// =============================================================================
// tb_secded_dec.sv : SECDED decoder with injected bit flips
// =============================================================================

module tb_secded_dec;

  localparam int NUM_CASES = 4;

  logic                 clk;
  logic [NUM_CASES-1:0] done;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  tb_case_control #(
      .NUM_CASES  (NUM_CASES),
      .CYCLE_LIMIT(100_000)
  ) u_control (
      .i_clk (clk),
      .i_done(done)
  );

  // ===========================================================================
  // Widths
  // ===========================================================================
  tb_secded_dec_case #(
      .DATA_W (64),
      .CASE_ID(0)
  ) u_case_64 (
      .clk   (clk),
      .o_done(done[0])
  );

  tb_secded_dec_case #(
      .DATA_W (133),
      .CASE_ID(1)
  ) u_case_133 (
      .clk   (clk),
      .o_done(done[1])
  );

  tb_secded_dec_case #(
      .DATA_W (262),
      .CASE_ID(2)
  ) u_case_262 (
      .clk   (clk),
      .o_done(done[2])
  );

  tb_secded_dec_case #(
      .DATA_W (516),
      .CASE_ID(3)
  ) u_case_516 (
      .clk   (clk),
      .o_done(done[3])
  );

  // ===========================================================================
  // Verdict
  // ===========================================================================
  initial begin
    u_control.wait_for_cases();
    u_control.finish_cases("tb_secded_dec");
  end

endmodule

// =============================================================================
// One width
// =============================================================================
module tb_secded_dec_case #(
    parameter int DATA_W  = 64,
    parameter int CASE_ID = 0
) (
    input  logic clk,
    output logic o_done
);

  localparam int CHECK_W = mi_secded_pkg::secded_check_width(DATA_W);
  localparam int CODE_W = DATA_W + CHECK_W;
  localparam int CLEAN_WORDS = 1000;
  localparam int SINGLE_WORDS = 8;
  localparam int DOUBLE_WORDS = 3000;
  localparam int TRIPLE_WORDS = 1000;
  localparam int LAST_POSITION = CODE_W - 1;

  logic [ CODE_W-1:0] code;
  logic [ DATA_W-1:0] data;
  logic               single;
  logic               double;
  logic [CHECK_W-1:0] syndrome;

  mi_secded_dec #(
      .DATA_W(DATA_W)
  ) u_dut (
      .i_code    (code),
      .o_data    (data),
      .o_single  (single),
      .o_double  (double),
      .o_syndrome(syndrome)
  );

  // ===========================================================================
  // Checks
  // ===========================================================================
  int checked;

  // Applies a code word and compares the outputs. A position of -1 means no
  // flip, 0 the overall parity bit, and both positions are given for a double.
  task automatic apply(input logic [DATA_W-1:0] original, input logic [CODE_W-1:0] word,
                       input int first_position, input int second_position);
    @(negedge clk);
    code = word;
    #1;
    checked++;
    if (first_position < 0) begin
      if (data !== original || single || double || syndrome !== '0) begin
        $error("width %0d: clean word flagged (single %0b double %0b syndrome %h)", DATA_W, single,
               double, syndrome);
      end
    end else if (second_position < 0) begin
      if (data !== original || !single || double ||
          syndrome !== {1'b1, (CHECK_W - 1)'(first_position)}) begin
        $error("width %0d: flip at position %0d not corrected (single %0b double %0b syndrome %h)",
               DATA_W, first_position, single, double, syndrome);
      end
    end else begin
      if (single || !double || syndrome !== {1'b0, (CHECK_W - 1)'(first_position ^ second_position)}
          ) begin
        $error("width %0d: flips at %0d and %0d not flagged (single %0b double %0b syndrome %h)",
               DATA_W, first_position, second_position, single, double, syndrome);
      end
    end
  endtask

  initial begin
    mi_tb_pkg::mi_tb_random              rng;
    logic                   [DATA_W-1:0] original;
    logic                   [CODE_W-1:0] clean;
    int                                  first;
    int                                  second;

    rng = new(mi_tb_pkg::run_seed() + 64'(CASE_ID) * 64'd49979687);
    o_done = 1'b0;
    checked = 0;

    // Clean words
    for (int n = 0; n < CLEAN_WORDS; n++) begin
      original = (n == 0) ? '0 : DATA_W'(rng.bits(DATA_W));
      clean = CODE_W'(mi_secded_ref_pkg::encode(DATA_W, mi_secded_ref_pkg::word_t'(original)));
      apply(original, clean, -1, -1);
    end

    // Every single flip of a few words
    for (int n = 0; n < SINGLE_WORDS; n++) begin
      original = (n == 0) ? '0 : DATA_W'(rng.bits(DATA_W));
      clean = CODE_W'(mi_secded_ref_pkg::encode(DATA_W, mi_secded_ref_pkg::word_t'(original)));
      for (int b = 0; b < CODE_W; b++) begin
        apply(original, clean ^ (CODE_W'(1) << b), mi_secded_ref_pkg::code_bit_position(DATA_W, b),
              -1);
      end
    end

    // Random double flips
    for (int n = 0; n < DOUBLE_WORDS; n++) begin
      original = DATA_W'(rng.bits(DATA_W));
      clean = CODE_W'(mi_secded_ref_pkg::encode(DATA_W, mi_secded_ref_pkg::word_t'(original)));
      first = int'(rng.below(CODE_W));
      second = int'(rng.below(CODE_W - 1));
      if (second >= first) begin
        second++;
      end
      apply(original, clean ^ (CODE_W'(1) << first) ^ (CODE_W'(1) << second),
            mi_secded_ref_pkg::code_bit_position(DATA_W, first),
            mi_secded_ref_pkg::code_bit_position(DATA_W, second));
    end

    // Random triple flips look like one flip at the XOR of their positions.
    // Past the last position they must be flagged as uncorrectable.
    for (int n = 0; n < TRIPLE_WORDS; n++) begin
      int third;
      int position;
      original = DATA_W'(rng.bits(DATA_W));
      clean = CODE_W'(mi_secded_ref_pkg::encode(DATA_W, mi_secded_ref_pkg::word_t'(original)));
      first = int'(rng.below(CODE_W));
      second = int'(rng.below(CODE_W));
      third = int'(rng.below(CODE_W));
      if (first == second || second == third || first == third) begin
        continue;
      end
      position = mi_secded_ref_pkg::code_bit_position(DATA_W, first) ^
          mi_secded_ref_pkg::code_bit_position(DATA_W, second) ^
          mi_secded_ref_pkg::code_bit_position(DATA_W, third);
      @(negedge clk);
      code = clean ^ (CODE_W'(1) << first) ^ (CODE_W'(1) << second) ^ (CODE_W'(1) << third);
      #1;
      checked++;
      if (position > LAST_POSITION && (single || !double)) begin
        $error("width %0d: triple flip to position %0d not flagged", DATA_W, position);
      end
      if (position <= LAST_POSITION && (!single || double)) begin
        $error("width %0d: triple flip to position %0d flagged as double", DATA_W, position);
      end
    end

    $display("width %0d: %0d words checked", DATA_W, checked);
    o_done = 1'b1;
  end

endmodule
