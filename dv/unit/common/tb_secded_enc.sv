// =============================================================================
// tb_secded_enc.sv : SECDED encoder against the reference code
// =============================================================================

module tb_secded_enc;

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
  tb_secded_enc_case #(
      .DATA_W (64),
      .CASE_ID(0)
  ) u_case_64 (
      .clk   (clk),
      .o_done(done[0])
  );

  tb_secded_enc_case #(
      .DATA_W (133),
      .CASE_ID(1)
  ) u_case_133 (
      .clk   (clk),
      .o_done(done[1])
  );

  tb_secded_enc_case #(
      .DATA_W (262),
      .CASE_ID(2)
  ) u_case_262 (
      .clk   (clk),
      .o_done(done[2])
  );

  tb_secded_enc_case #(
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
    u_control.finish_cases("tb_secded_enc");
  end

endmodule

// =============================================================================
// One width
// =============================================================================
module tb_secded_enc_case #(
    parameter int DATA_W  = 64,
    parameter int CASE_ID = 0
) (
    input  logic clk,
    output logic o_done
);

  localparam int CODE_W = mi_secded_pkg::secded_code_width(DATA_W);
  localparam int WORDS = 3000;

  logic [DATA_W-1:0] data;
  logic [CODE_W-1:0] code;

  mi_secded_enc #(
      .DATA_W(DATA_W)
  ) u_dut (
      .i_data(data),
      .o_code(code)
  );

  initial begin
    mi_tb_pkg::mi_tb_random rng;
    logic [CODE_W-1:0] expected;

    rng = new(mi_tb_pkg::run_seed() + 64'(CASE_ID) * 64'd32452843);
    o_done = 1'b0;

    if (CODE_W != DATA_W + mi_secded_ref_pkg::hamming_bits(DATA_W) + 1) begin
      $error("width %0d: code width %0d", DATA_W, CODE_W);
    end

    for (int n = 0; n < WORDS; n++) begin
      @(negedge clk);
      case (n)
        0: data = '0;
        1: data = '1;
        default: begin
          data = DATA_W'(rng.bits(DATA_W));
          if (rng.chance(10)) begin
            data = DATA_W'(1) << rng.below(DATA_W);
          end
        end
      endcase
      #1;
      expected = CODE_W'(mi_secded_ref_pkg::encode(DATA_W, mi_secded_ref_pkg::word_t'(data)));
      if (code !== expected) begin
        $error("width %0d: data %h gave code %h, expected %h", DATA_W, data, code, expected);
      end
      if (n == 0 && code !== '0) begin
        $error("width %0d: zero data gave a nonzero code word", DATA_W);
      end
    end
    o_done = 1'b1;
  end

endmodule
