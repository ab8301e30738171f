// =============================================================================
// mi_fw_pkg.sv : flow watch records, timing and hash table
// =============================================================================

package mi_fw_pkg;

  import mi_pkg::*;

  // ===========================================================================
  // Timing (cycles after the slot is on i_slot)
  // ===========================================================================
  localparam int FW_CYC_DECODE = 2;
  localparam int FW_CYC_SELECT = 3;
  localparam int FW_CYC_EXEC = 4;
  localparam int FW_CYC_OUT = TMD_LAT;

  // ===========================================================================
  // Records
  // ===========================================================================
  localparam int FW_PER_WORD = 4;
  localparam int FW_SLOT_W = $clog2(FW_PER_WORD);
  localparam int FW_ADDR_W = FW_IDX_W - FW_SLOT_W;
  localparam int FW_REC_W = 64;
  localparam int FW_SIG_W = 16;
  localparam int FW_BUCKET_W = 8;
  localparam int FW_STAMP_W = 30;
  localparam int FW_CRC_W = 32;
  localparam int FW_HASH_BITS = FW_HASH_CONT * CONT_W;

  // Record bits 63:0 as software sees them
  typedef struct packed {
    logic                   valid;
    logic                   refresh_due;
    logic [FW_SIG_W-1:0]    signature;
    logic [FW_BUCKET_W-1:0] lat_bucket;
    logic [FW_BUCKET_W-1:0] depth_bucket;
    logic [FW_STAMP_W-1:0]  stamp;
  } fw_record_t;

  typedef fw_record_t [FW_PER_WORD-1:0] fw_word_t;

  // Accesses of the record pipeline
  typedef enum logic [2:0] {
    FW_ACC_NONE  = 3'd0,
    FW_ACC_FRAME = 3'd1,
    FW_ACC_READ  = 3'd2,
    FW_ACC_WRITE = 3'd3,
    FW_ACC_SCRUB = 3'd4
  } fw_access_e;

  // Record reasons, bits as in the report header
  typedef struct packed {
    logic refresh;
    logic evict;
    logic new_flow;
    logic depth;
    logic latency;
  } fw_rec_reasons_t;

  // ===========================================================================
  // Hysteresis entries
  // ===========================================================================
  localparam int FW_THRESH_W = 33;

  typedef struct packed {
    logic                   state;
    logic                   enable;
    logic                   depth_metric;
    logic [FW_THRESH_W-1:0] low;
    logic [FW_THRESH_W-1:0] high;
  } fw_hyst_t;

  // Table data word 2 of a hysteresis entry
  localparam int FWQ_HIGH32 = 0;
  localparam int FWQ_LOW32 = 1;
  localparam int FWQ_DEPTH = 2;
  localparam int FWQ_ENABLE = 3;
  localparam int FWQ_STATE = 4;

  // ===========================================================================
  // Hash
  // ===========================================================================
  // Column i is the CRC of the 384-bit string with only bit i set, bit 0
  // being the last bit shifted in.
  function automatic logic [FW_HASH_BITS-1:0][FW_CRC_W-1:0] fw_crc_columns();
    logic [FW_HASH_BITS-1:0][FW_CRC_W-1:0] columns;
    logic [    FW_CRC_W-1:0]               column;
    column = FW_POLY;
    for (int i = 0; i < FW_HASH_BITS; i++) begin
      columns[i] = column;
      column = {column[FW_CRC_W-2:0], 1'b0} ^ (column[FW_CRC_W-1] ? FW_POLY : '0);
    end
    return columns;
  endfunction

  // Row b selects the input bits that feed CRC bit b
  function automatic logic [FW_CRC_W-1:0][FW_HASH_BITS-1:0] fw_crc_rows();
    logic [FW_HASH_BITS-1:0][    FW_CRC_W-1:0] columns;
    logic [    FW_CRC_W-1:0][FW_HASH_BITS-1:0] rows;
    columns = fw_crc_columns();
    for (int b = 0; b < FW_CRC_W; b++) begin
      for (int i = 0; i < FW_HASH_BITS; i++) begin
        rows[b][i] = columns[i][b];
      end
    end
    return rows;
  endfunction

endpackage
