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
  logic [HAMMING_W-1:0][DATA_W-1:0] coverage;
  logic [HAMMING_W-1:0]             syndrome;
  logic                             parity_error;

  for (genvar i = 0; i < DATA_W; i++) begin : g_data
    localparam int unsigned POSITION = secded_data_position(i);
    for (genvar j = 0; j < HAMMING_W; j++) begin : g_check
      assign coverage[j][i] = POSITION[j] & data[i];
    end
  end

  for (genvar j = 0; j < HAMMING_W; j++) begin : g_syndrome
    assign syndrome[j] = hamming[j] ^ (^coverage[j]);
  end

  assign parity_error = ^i_code;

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
