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
    // One cycle after i_hv
    output logic [    FW_CRC_W-1:0]                 o_crc
);

  localparam logic [FW_CRC_W-1:0][FW_HASH_BITS-1:0] ROWS = fw_crc_rows();

  // ===========================================================================
  // Container select
  // ===========================================================================
  // Word 0 is shifted in first, so it takes the top bits of the input string
  logic [FW_HASH_BITS-1:0] string_bits;

  always_comb begin
    string_bits = '0;
    for (int w = 0; w < FW_HASH_CONT; w++) begin
      for (int c = 0; c < NUM_CONT; c++) begin
        if (i_hash_valid[w] && (32'(i_hash_cont[w]) == c)) begin
          string_bits[(FW_HASH_CONT-1-w)*CONT_W+:CONT_W] = i_hv[c];
        end
      end
    end
  end

  // ===========================================================================
  // Partial sums, then their sum
  // ===========================================================================
  logic [FW_HASH_GROUPS-1:0][FW_CRC_W-1:0] partial;
  logic [FW_HASH_GROUPS-1:0][FW_CRC_W-1:0] partial_r;

  always_comb begin
    for (int g = 0; g < FW_HASH_GROUPS; g++) begin
      for (int b = 0; b < FW_CRC_W; b++) begin
        partial[g][b] = ^(string_bits[g*FW_GROUP_BITS+:FW_GROUP_BITS] &
                          ROWS[b][g*FW_GROUP_BITS+:FW_GROUP_BITS]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    partial_r <= partial;
  end

  always_comb begin
    o_crc = '0;
    for (int g = 0; g < FW_HASH_GROUPS; g++) begin
      o_crc = o_crc ^ partial_r[g];
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
  logic [FW_HASH_CONT-1:0] tail_mask;

  assign tail_mask = {1'b1, i_hash_valid[FW_HASH_CONT-1:1]};

  a_right_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_hash_valid & ~tail_mask) == '0)
  else $error("mi_fw_hash: hash words not right-aligned");

endmodule
