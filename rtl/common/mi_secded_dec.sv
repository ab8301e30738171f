// =============================================================================
// mi_secded_dec.sv : SECDED decoder and corrector
// =============================================================================

module mi_secded_dec
  import mi_secded_pkg::*;
#(
    parameter  int DATA_W    = 64,
    localparam int HAMMING_W = secded_hamming_width(DATA_W),
    localparam int CHECK_W   = secded_check_width(DATA_W),
    localparam int CODE_W    = secded_code_width(DATA_W)
) (
    input  logic [ CODE_W-1:0] i_code,
    output logic [ DATA_W-1:0] o_data,
    output logic               o_single,
    output logic               o_double,
    output logic [CHECK_W-1:0] o_syndrome
);

  localparam int unsigned LAST_POSITION = DATA_W + HAMMING_W;

  // ===========================================================================
  // Fields
  // ===========================================================================
  logic [   DATA_W-1:0] data;
  logic [HAMMING_W-1:0] hamming;

  assign data    = i_code[DATA_LSB+:DATA_W];
  assign hamming = i_code[secded_hamming_lsb(DATA_W)+:HAMMING_W];

  // ===========================================================================
  // Syndrome
  // ===========================================================================
  // The check bits are formed again from the data as received
  logic [   CODE_W-1:0] recoded;
  logic [HAMMING_W-1:0] syndrome;
  logic                 parity_error;

  mi_secded_enc #(
      .DATA_W(DATA_W)
  ) u_recode (
      .i_data(data),
      .o_code(recoded)
  );

  assign syndrome     = hamming ^ recoded[secded_hamming_lsb(DATA_W)+:HAMMING_W];
  assign parity_error = ^i_code;

  // Only the Hamming bits of the new code word are compared
  // verilator lint_off UNUSEDSIGNAL
  logic unused_recoded;
  assign unused_recoded = ^{recoded[DATA_LSB+:DATA_W], recoded[secded_parity_bit(DATA_W)]};
  // verilator lint_on UNUSEDSIGNAL

  // ===========================================================================
  // Classification
  // ===========================================================================
  // An odd error pattern that points past the last position is at least three
  // flips, so it is reported as uncorrectable instead of being corrected.
  logic syndrome_zero;
  logic position_valid;

  assign syndrome_zero  = (syndrome == '0);
  assign position_valid = (32'(syndrome) <= LAST_POSITION);

  assign o_single       = parity_error & position_valid;
  assign o_double       = (~parity_error & ~syndrome_zero) | (parity_error & ~position_valid);
  assign o_syndrome     = {parity_error, syndrome};

  // ===========================================================================
  // Correction
  // ===========================================================================
  for (genvar i = 0; i < DATA_W; i++) begin : g_correct
    localparam int unsigned POSITION = secded_data_position(i);
    assign o_data[i] = data[i] ^ (parity_error & (32'(syndrome) == POSITION));
  end

endmodule
