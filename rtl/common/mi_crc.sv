// =============================================================================
// mi_crc.sv : parallel CRC of one data word
// =============================================================================

module mi_crc #(
    parameter int               CRC_W = 32,
    parameter logic [CRC_W-1:0] POLY  = 32'h04C1_1DB7,
    parameter int               IN_W  = 128,
    parameter int               OUT_W = CRC_W
) (
    input  logic [ IN_W-1:0] i_data,
    output logic [OUT_W-1:0] o_crc
);

  // ===========================================================================
  // XOR matrix
  // ===========================================================================
  // The CRC starts at zero, so it is linear in the data. Column i holds the
  // CRC of the word with only bit i set, shifted in from the top bit down,
  // which is the CRC of bit 0 alone advanced by i zero bits.
  typedef logic [OUT_W-1:0][IN_W-1:0] matrix_t;

  function automatic matrix_t build_matrix();
    matrix_t             matrix;
    logic    [CRC_W-1:0] column;
    column = POLY;
    for (int i = 0; i < IN_W; i++) begin
      for (int j = 0; j < OUT_W; j++) begin
        matrix[j][i] = column[j];
      end
      column = {column[CRC_W-2:0], 1'b0} ^ (column[CRC_W-1] ? POLY : '0);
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
    $error("mi_crc: OUT_W must be 1 to CRC_W");
  end

endmodule
