// =============================================================================
// mi_em_crc.sv : parallel CRC-32 row hash
// =============================================================================

module mi_em_crc #(
    parameter logic [31:0] POLY  = 32'h04C1_1DB7,
    parameter int          IN_W  = 128,
    parameter int          OUT_W = 32
) (
    input  logic [ IN_W-1:0] i_data,
    output logic [OUT_W-1:0] o_crc
);

  localparam int CRC_W = 32;

  // ===========================================================================
  // XOR matrix
  // ===========================================================================
  // The CRC starts at zero, so it is linear in the data. Column i holds the
  // CRC of the word with only bit i set, shifted in from the top bit down.
  typedef logic [OUT_W-1:0][IN_W-1:0] matrix_t;

  function automatic logic [CRC_W-1:0] unit_crc(input int bit_index);
    logic [CRC_W-1:0] crc;
    logic             feedback;
    crc = '0;
    for (int i = IN_W - 1; i >= 0; i--) begin
      feedback = crc[CRC_W-1] ^ (i == bit_index);
      crc      = {crc[CRC_W-2:0], 1'b0} ^ (feedback ? POLY : '0);
    end
    return crc;
  endfunction

  function automatic matrix_t build_matrix();
    matrix_t             matrix;
    logic    [CRC_W-1:0] column;
    for (int i = 0; i < IN_W; i++) begin
      column = unit_crc(i);
      for (int j = 0; j < OUT_W; j++) begin
        matrix[j][i] = column[j];
      end
    end
    return matrix;
  endfunction

  localparam matrix_t MATRIX = build_matrix();

  // ===========================================================================
  // XOR trees
  // ===========================================================================
  for (genvar j = 0; j < OUT_W; j++) begin : g_bit
    assign o_crc[j] = ^(i_data & MATRIX[j]);
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
  if (OUT_W < 1 || OUT_W > CRC_W) begin : g_width_check
    $error("mi_em_crc: OUT_W must be 1 to 32");
  end

endmodule
