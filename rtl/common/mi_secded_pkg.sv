// =============================================================================
// mi_secded_pkg.sv : SECDED code widths and layout
// =============================================================================

package mi_secded_pkg;

  // ===========================================================================
  // Widths
  // ===========================================================================
  localparam int unsigned MAX_HAMMING_W = 30;

  function automatic int unsigned secded_hamming_width(input int unsigned data_w);
    int unsigned width;
    width = 1;
    while ((32'd1 << width) < data_w + width + 1) begin
      width++;
    end
    return width;
  endfunction

  function automatic int unsigned secded_check_width(input int unsigned data_w);
    return secded_hamming_width(data_w) + 1;
  endfunction

  function automatic int unsigned secded_code_width(input int unsigned data_w);
    return data_w + secded_check_width(data_w);
  endfunction

  // ===========================================================================
  // Code word layout
  // ===========================================================================
  // Data sits in the low bits, the Hamming bits above it and the overall parity
  // bit on top, so an all-zero data word encodes to an all-zero code word.
  localparam int unsigned DATA_LSB = 0;

  function automatic int unsigned secded_hamming_lsb(input int unsigned data_w);
    return data_w;
  endfunction

  function automatic int unsigned secded_parity_bit(input int unsigned data_w);
    return data_w + secded_hamming_width(data_w);
  endfunction

  // Hamming bit j covers every position with bit j set
  function automatic int unsigned secded_check_position(input int unsigned index);
    return 32'd1 << index;
  endfunction

  // Data bit i takes the i-th position that is not a power of two
  function automatic int unsigned secded_data_position(input int unsigned index);
    int unsigned position;
    position = index + 1;
    for (int unsigned j = 0; j <= MAX_HAMMING_W; j++) begin
      if ((32'd1 << j) <= position) begin
        position++;
      end
    end
    return position;
  endfunction

endpackage
