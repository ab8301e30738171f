// =============================================================================
// mi_em_ref_pkg.sv : exact-match reference hash, layouts and locations
// =============================================================================

package mi_em_ref_pkg;

  import mi_pkg::*;
  import mi_secded_ref_pkg::*;

  // ===========================================================================
  // Sizes
  // ===========================================================================
  localparam int NUM_BANKS = 2;
  localparam int ENTRY_W = $bits(em_entry_t);
  localparam int CODE_W = ENTRY_W + hamming_bits(ENTRY_W) + 1;
  localparam int BANK_LOCS = EM_ROWS * EM_WAYS;
  localparam int NUM_LOCS = NUM_BANKS * BANK_LOCS;

  // Maintenance index and data words
  localparam int IDX_BANK = 16;
  localparam int IDX_ROW_LSB = 7;
  localparam int WORD_ADATA = 4;
  localparam int WORD_CTRL = 8;
  localparam int CTRL_VALID = 31;

  // ===========================================================================
  // Hash
  // ===========================================================================
  // Bit-serial CRC-32, key bit 127 first, zero start, no reflection
  function automatic logic [31:0] crc_serial(input logic [31:0] poly, input logic [KEY_W-1:0] key);
    logic [31:0] crc;
    logic        feedback;
    crc = '0;
    for (int i = KEY_W - 1; i >= 0; i--) begin
      feedback = crc[31] ^ key[i];
      crc      = {crc[30:0], 1'b0} ^ (feedback ? poly : 32'd0);
    end
    return crc;
  endfunction

  function automatic int row_of(input int bank, input logic [KEY_W-1:0] key);
    logic [31:0] crc;
    crc = crc_serial((bank == 0) ? EM_POLY0 : EM_POLY1, key);
    return int'(crc % 32'(EM_ROWS));
  endfunction

  // ===========================================================================
  // Locations
  // ===========================================================================
  function automatic int loc_of(input int bank, input int row, input int way);
    return (bank * EM_ROWS + row) * EM_WAYS + way;
  endfunction

  function automatic int loc_bank(input int loc);
    return loc / BANK_LOCS;
  endfunction

  function automatic int loc_row(input int loc);
    return (loc / EM_WAYS) % EM_ROWS;
  endfunction

  function automatic int loc_way(input int loc);
    return loc % EM_WAYS;
  endfunction

  function automatic logic [MAINT_IDX_W-1:0] loc_index(input int loc);
    logic [MAINT_IDX_W-1:0] index;
    index = '0;
    index[IDX_BANK] = 1'(loc_bank(loc));
    index[IDX_ROW_LSB+:9] = 9'(loc_row(loc));
    index[2:0] = 3'(loc_way(loc));
    return index;
  endfunction

  // Error-log address: row in bits 15:7, way in bits 2:0
  function automatic logic [15:0] loc_ecc_addr(input int loc);
    return 16'((loc_row(loc) << IDX_ROW_LSB) | loc_way(loc));
  endfunction

  // ===========================================================================
  // Maintenance data words
  // ===========================================================================
  function automatic logic [MAINT_DATA_W-1:0] entry_words(input em_entry_t entry);
    logic [MAINT_DATA_W-1:0] words;
    words = '0;
    words[0+:KEY_W] = entry.key;
    words[WORD_ADATA*32+:ACT_DATA_W] = entry.data;
    words[WORD_CTRL*32+:ACT_NUM_W] = entry.action;
    words[WORD_CTRL*32+CTRL_VALID] = entry.valid;
    return words;
  endfunction

  // ===========================================================================
  // SECDED
  // ===========================================================================
  function automatic logic [CODE_W-1:0] entry_code(input em_entry_t entry);
    return CODE_W'(encode(ENTRY_W, word_t'(entry)));
  endfunction

endpackage
