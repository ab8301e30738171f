// =============================================================================
// mi_secded_ref_pkg.sv : reference SECDED code for the testbenches
// =============================================================================

package mi_secded_ref_pkg;

  localparam int MAX_CODE = 1024;

  typedef logic [MAX_CODE-1:0] word_t;

  // Smallest r with 2^r >= data bits + r + 1
  function automatic int hamming_bits(input int data_w);
    int r;
    r = 0;
    while ((1 << r) < data_w + r + 1) begin
      r++;
    end
    return r;
  endfunction

  function automatic bit is_power_of_two(input int value);
    return value != 0 && (value & (value - 1)) == 0;
  endfunction

  // Hamming position of each data bit, counted along the code word
  function automatic int data_position(input int data_w, input int index);
    int seen;
    seen = 0;
    for (int position = 1; position <= data_w + hamming_bits(data_w); position++) begin
      if (!is_power_of_two(position)) begin
        if (seen == index) begin
          return position;
        end
        seen++;
      end
    end
    return -1;
  endfunction

  // Hamming position of a bit of the packed code word {parity, hamming, data}
  function automatic int code_bit_position(input int data_w, input int bit_index);
    if (bit_index < data_w) begin
      return data_position(data_w, bit_index);
    end else if (bit_index < data_w + hamming_bits(data_w)) begin
      return 1 << (bit_index - data_w);
    end
    return 0;
  endfunction

  // Syndrome the decoder gives for a flip pattern of a code word: the parity
  // error above the XOR of the Hamming positions of the flipped bits
  function automatic int unsigned flip_syndrome(input int data_w, input word_t mask);
    int r;
    int position;
    bit parity;
    r = hamming_bits(data_w);
    position = 0;
    parity = 1'b0;
    for (int b = 0; b < data_w + r + 1; b++) begin
      if (mask[b]) begin
        position ^= code_bit_position(data_w, b);
        parity ^= 1'b1;
      end
    end
    return (int'(parity) << r) | position;
  endfunction

  // Builds the code word in position order, then packs it
  function automatic word_t encode(input int data_w, input word_t data);
    int    r;
    int    total;
    bit    position_bits[MAX_CODE];
    bit    parity;
    bit    overall;
    int    next_data;
    word_t code;

    r = hamming_bits(data_w);
    total = data_w + r;
    next_data = 0;
    for (int position = 1; position <= total; position++) begin
      position_bits[position] = 1'b0;
      if (!is_power_of_two(position)) begin
        position_bits[position] = data[next_data];
        next_data++;
      end
    end

    for (int j = 0; j < r; j++) begin
      parity = 1'b0;
      for (int position = 1; position <= total; position++) begin
        if ((position & (1 << j)) != 0 && position != (1 << j)) begin
          parity ^= position_bits[position];
        end
      end
      position_bits[1<<j] = parity;
    end

    overall = 1'b0;
    for (int position = 1; position <= total; position++) begin
      overall ^= position_bits[position];
    end

    code = '0;
    for (int i = 0; i < data_w; i++) begin
      code[i] = data[i];
    end
    for (int j = 0; j < r; j++) begin
      code[data_w+j] = position_bits[1<<j];
    end
    code[data_w+r] = overall;
    return code;
  endfunction

endpackage
