// =============================================================================
// mi_csr_pkg.sv : configuration unit register map and local types
// =============================================================================

package mi_csr_pkg;

  import mi_pkg::*;

  // ===========================================================================
  // AXI4-Lite
  // ===========================================================================
  localparam int AXI_DATA_W = 32;
  localparam int AXI_STRB_W = AXI_DATA_W / 8;
  localparam int AXI_RESP_W = 2;
  localparam int AXI_PROT_W = 3;

  localparam logic [AXI_RESP_W-1:0] RESP_OKAY = 2'b00;
  localparam logic [AXI_RESP_W-1:0] RESP_SLVERR = 2'b10;

  // Access held in the slave, in the order it reaches the register bus
  typedef enum logic [1:0] {
    ACC_NONE  = 2'd0,
    ACC_WRITE = 2'd1,
    ACC_READ  = 2'd2
  } access_e;

  // ===========================================================================
  // Block selects (address bits 15:8 or 15:9)
  // ===========================================================================
  localparam logic [7:0] PAGE_GLOBAL = RB_GLOBAL[15:8];
  localparam logic [7:0] PAGE_TABLE = RB_TABLE[15:8];
  localparam logic [6:0] PAGE_COUNTERS = RB_COUNTERS[15:9];
  localparam logic [6:0] PAGE_ECC = RB_ECC[15:9];

  // ===========================================================================
  // Global registers (offset within the page)
  // ===========================================================================
  localparam logic [7:0] GLB_ID = 8'h00;
  localparam logic [7:0] GLB_VERSION = 8'h04;
  localparam logic [7:0] GLB_CTRL = 8'h08;
  localparam logic [7:0] GLB_STATUS = 8'h0C;
  localparam logic [7:0] GLB_IRQ_STATUS = 8'h10;
  localparam logic [7:0] GLB_IRQ_ENABLE = 8'h14;
  localparam logic [7:0] GLB_SCRUB_INTERVAL = 8'h18;
  localparam logic [7:0] GLB_COUNTER_CLEAR = 8'h1C;
  localparam logic [7:0] GLB_BANK_SWITCH = 8'h20;
  localparam logic [7:0] GLB_ECC_UNCORR = 8'h24;

  localparam logic [31:0] ID_VALUE = 32'h4D49_4E54;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0000;

  localparam int GCTRL_W = $bits(global_ctrl_t);

  localparam int STATUS_SWEEP_BUSY = 0;
  localparam int STATUS_ACTIVE_BANK = 1;
  localparam int STATUS_SWITCH_PENDING = 2;
  localparam int STATUS_TABLE_BUSY = 3;

  localparam int SCRUB_INTERVAL_W = 16;
  localparam logic [SCRUB_INTERVAL_W-1:0] SCRUB_INTERVAL_RESET = 16'h1000;
  localparam logic [SCRUB_INTERVAL_W-1:0] SCRUB_INTERVAL_MIN = 16'd16;

  // Interrupt sources
  localparam int IRQ_ECC_CORR = 0;
  localparam int IRQ_ECC_UNCORR = 1;
  localparam int IRQ_PARSE_ERR = 2;
  localparam int IRQ_TRUNCATED = 3;
  localparam int IRQ_RPT_DROP = 4;
  localparam int IRQ_RX_ERR = 5;
  localparam int IRQ_W = 6;

  // ===========================================================================
  // Table access registers (offset within the page)
  // ===========================================================================
  localparam logic [7:0] TBL_CMD_OFF = 8'h00;
  localparam logic [7:0] TBL_INDEX_OFF = 8'h04;
  localparam logic [7:0] TBL_STATUS_OFF = 8'h08;
  localparam logic [7:0] TBL_WDATA_OFF = 8'h40;
  localparam logic [7:0] TBL_RDATA_OFF = 8'hA0;

  // TBL_CMD fields
  localparam int CMD_OP_LSB = 0;
  localparam int CMD_OP_W = 2;
  localparam int CMD_TABLE_LSB = 4;
  localparam int CMD_TABLE_W = 4;
  localparam int CMD_STAGE_LSB = 8;
  localparam int CMD_STAGE_W = 3;

  // TBL_STATUS bits
  localparam int TSTAT_BUSY = 0;
  localparam int TSTAT_DONE = 1;
  localparam int TSTAT_ECC_SINGLE = 2;
  localparam int TSTAT_ECC_DOUBLE = 3;
  localparam int TSTAT_ERROR = 4;

  // Exact-match index fields
  localparam int EM_IDX_BANK = 16;
  localparam int EM_IDX_ROW_LSB = 7;
  localparam int EM_IDX_ROW_W = 9;
  localparam int EM_IDX_PAD_LSB = 3;
  localparam int EM_IDX_PAD_W = 4;
  localparam int EM_IDX_WAY_W = 3;

  // ===========================================================================
  // Counters and error log
  // ===========================================================================
  localparam int COUNTER_W = 32;
  localparam int NUM_EVENTS = $bits(frame_events_t);
  localparam int STAGE_COUNTERS = 4;
  localparam int NUM_COUNTERS = NUM_EVENTS + STAGE_COUNTERS * NUM_STAGES;

  // Stage counters sit at 0x0880 + 16 * stage, hit and miss for EM and TCM
  localparam logic [4:0] STAGE_COUNTER_BLOCK = 5'h08;
  localparam int STAGE_EM_HIT = 0;
  localparam int STAGE_EM_MISS = 1;
  localparam int STAGE_TCM_HIT = 2;
  localparam int STAGE_TCM_MISS = 3;

  // Registers number the RAMs as the six-stage build does, so the flow records
  // are RAM 30 in every build. Inside the block they stay at entry RAM_FW.
  localparam int MAP_STAGES = 6;
  localparam int RAM_REG_FW = RAMS_PER_STAGE * MAP_STAGES;
  localparam int RAM_REGS = RAM_REG_FW + 1;

  localparam int ECC_ADDR_W = 16;
  localparam int ECC_SYNDROME_W = 10;
  localparam int ECC_INFO_UNCORR = 16;

  localparam logic [1:0] ECC_REG_CORR = 2'd0;
  localparam logic [1:0] ECC_REG_UNCORR = 2'd1;
  localparam logic [1:0] ECC_REG_ADDR = 2'd2;
  localparam logic [1:0] ECC_REG_INFO = 2'd3;

  // ===========================================================================
  // Reset sweep, scrubber and maintenance requests
  // ===========================================================================

  // Sources of maintenance slots, served in request order
  typedef enum logic [1:0] {
    REQ_CMD   = 2'd0,
    REQ_BANK  = 2'd1,
    REQ_SCRUB = 2'd2
  } maint_req_e;

  localparam int MAINT_QUEUE_DEPTH = 3;

  // Tables the scrubber walks, in walk order within a stage
  typedef enum logic [2:0] {
    WALK_EM      = 3'd0,
    WALK_TCM_RES = 3'd1,
    WALK_ACT     = 3'd2,
    WALK_SAL     = 3'd3,
    WALK_FW      = 3'd4
  } walk_table_e;

  localparam int WALK_INDEX_W = $clog2((SAL_WORDS > FW_WORDS) ? SAL_WORDS : FW_WORDS);

  // Flow records are scrubbed a word at a time, four records per word
  localparam int FW_RECORDS_PER_WORD_LOG2 = 2;

endpackage
