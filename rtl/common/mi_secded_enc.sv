// =============================================================================
// mi_secded_enc.sv : SECDED encoder
// =============================================================================

module mi_secded_enc
  import mi_secded_pkg::*;
#(
    parameter  int DATA_W    = 64,
    localparam int HAMMING_W = secded_hamming_width(DATA_W),
    localparam int CODE_W    = secded_code_width(DATA_W)
) (
    input  logic [DATA_W-1:0] i_data,
    output logic [CODE_W-1:0] o_code
);

  // ===========================================================================
  // Coverage of each Hamming bit
  // ===========================================================================
  logic [HAMMING_W-1:0][DATA_W-1:0] coverage;
  logic [HAMMING_W-1:0]             hamming;
  logic                             parity;

  for (genvar i = 0; i < DATA_W; i++) begin : g_data
    localparam int unsigned POSITION = secded_data_position(i);
    for (genvar j = 0; j < HAMMING_W; j++) begin : g_check
      assign coverage[j][i] = POSITION[j] & i_data[i];
    end
  end

  for (genvar j = 0; j < HAMMING_W; j++) begin : g_hamming
    assign hamming[j] = ^coverage[j];
  end

  assign parity = ^{hamming, i_data};

  // ===========================================================================
  // Code word
  // ===========================================================================
  assign o_code[DATA_LSB+:DATA_W] = i_data;
  assign o_code[secded_hamming_lsb(DATA_W)+:HAMMING_W] = hamming;
  assign o_code[secded_parity_bit(DATA_W)] = parity;

endmodule
