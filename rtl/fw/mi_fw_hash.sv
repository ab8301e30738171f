// =============================================================================
// mi_fw_hash.sv : flow hash over the selected containers
// =============================================================================

module mi_fw_hash
  import mi_pkg::*;
  import mi_fw_pkg::*;
(
    input  logic                                    i_clk,
    input  logic                                    i_rst_n,
    input  logic [    NUM_CONT-1:0][    CONT_W-1:0] i_hv,
    input  logic [FW_HASH_CONT-1:0]                 i_hash_valid,
    input  logic [FW_HASH_CONT-1:0][CONT_IDX_W-1:0] i_hash_cont,
    // In the cycle of i_hv
    output logic [    FW_CRC_W-1:0]                 o_crc
);

  // ===========================================================================
  // Container select
  // ===========================================================================
  // Word 0 is shifted in first, so it takes the top bits of the input string.
  // Each word is one multiplexer indexed by its container number, so the
  // select is a balanced tree rather than a chain of compares.
  logic [FW_HASH_BITS-1:0] string_bits;

  always_comb begin
    string_bits = '0;
    for (int w = 0; w < FW_HASH_CONT; w++) begin
      if (i_hash_valid[w] && (32'(i_hash_cont[w]) < NUM_CONT)) begin
        string_bits[(FW_HASH_CONT-1-w)*CONT_W+:CONT_W] = i_hv[i_hash_cont[w]];
      end
    end
  end

  // ===========================================================================
  // Remainder
  // ===========================================================================
  // The caller registers the result within the cycle, so the hash has no
  // register of its own.
  mi_crc #(
      .CRC_W(FW_CRC_W),
      .POLY (FW_POLY),
      .IN_W (FW_HASH_BITS)
  ) u_crc (
      .i_data(string_bits),
      .o_crc (o_crc)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================
  logic [FW_HASH_CONT-1:0] tail_mask;

  assign tail_mask = {1'b1, i_hash_valid[FW_HASH_CONT-1:1]};

  a_right_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_hash_valid & ~tail_mask) == '0)
  else $error("mi_fw_hash: hash words not right-aligned");

endmodule
