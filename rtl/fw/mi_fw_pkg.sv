// =============================================================================
// mi_fw_pkg.sv : flow watch records, timing and fields
// =============================================================================

package mi_fw_pkg;

  import mi_pkg::*;

  // ===========================================================================
  // Timing (cycles after the slot is on i_slot)
  // ===========================================================================
  localparam int FW_CYC_ACCESS = 1;
  localparam int FW_CYC_DECODE = 3;
  localparam int FW_CYC_SELECT = 4;
  localparam int FW_CYC_EXEC = 5;
  localparam int FW_CYC_OUT = FW_LAT;

  // ===========================================================================
  // Configuration
  // ===========================================================================
  localparam int FW_LAT_SHIFT_W = 6;
  localparam int FW_DEPTH_SHIFT_W = 5;
  localparam int FW_TIME_SHIFT_W = 5;

  // FW_HASH_SEL valid bit, above the container number
  localparam int FW_SEL_VALID_BIT = 31;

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

  // Table data words that a command carries, and those of a record
  localparam int FW_TABLE_WORDS = 3;
  localparam int FWR_WORD_LO = 0;
  localparam int FWR_WORD_HI = 1;

  // Configuration registers other than the hash selection
  typedef struct packed {
    logic [FW_LAT_SHIFT_W-1:0]   lat_shift;
    logic [FW_DEPTH_SHIFT_W-1:0] depth_shift;
    logic [FW_BUCKET_W-1:0]      lat_delta;
    logic [FW_BUCKET_W-1:0]      depth_delta;
    logic [FW_STAMP_W-1:0]       refresh;
    logic [FW_TIME_SHIFT_W-1:0]  time_shift;
  } fw_config_t;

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

  // Table data words of a hysteresis entry, and the bits of word 2
  localparam int FWQ_WORD_HIGH = 0;
  localparam int FWQ_WORD_LOW = 1;
  localparam int FWQ_WORD_CTRL = 2;
  localparam int FWQ_HIGH32 = 0;
  localparam int FWQ_LOW32 = 1;
  localparam int FWQ_DEPTH = 2;
  localparam int FWQ_ENABLE = 3;
  localparam int FWQ_STATE = 4;

endpackage
