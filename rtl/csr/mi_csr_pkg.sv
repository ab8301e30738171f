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
  // Block selects
  // ===========================================================================
  // The global and table registers sit in pages of 256 bytes, the counters
  // and the error log in blocks of 512 bytes. Registers are words.
  localparam int WORD_LSB = $clog2(AXI_STRB_W);
  localparam int PAGE_OFFSET_W = 8;
  localparam int PAGE_W = RB_ADDR_W - PAGE_OFFSET_W;
  localparam int BLOCK_OFFSET_W = 9;
  localparam int BLOCK_W = RB_ADDR_W - BLOCK_OFFSET_W;

  typedef logic [PAGE_OFFSET_W-1:0] page_offset_t;

  localparam logic [PAGE_W-1:0] PAGE_GLOBAL = RB_GLOBAL[RB_ADDR_W-1:PAGE_OFFSET_W];
  localparam logic [PAGE_W-1:0] PAGE_TABLE = RB_TABLE[RB_ADDR_W-1:PAGE_OFFSET_W];
  localparam logic [BLOCK_W-1:0] PAGE_COUNTERS = RB_COUNTERS[RB_ADDR_W-1:BLOCK_OFFSET_W];
  localparam logic [BLOCK_W-1:0] PAGE_ECC = RB_ECC[RB_ADDR_W-1:BLOCK_OFFSET_W];

  // ===========================================================================
  // Global registers (offset within the page)
  // ===========================================================================
  localparam page_offset_t GLB_ID = 'h00;
  localparam page_offset_t GLB_VERSION = 'h04;
  localparam page_offset_t GLB_CTRL = 'h08;
  localparam page_offset_t GLB_STATUS = 'h0C;
  localparam page_offset_t GLB_IRQ_STATUS = 'h10;
  localparam page_offset_t GLB_IRQ_ENABLE = 'h14;
  localparam page_offset_t GLB_SCRUB_INTERVAL = 'h18;
  localparam page_offset_t GLB_COUNTER_CLEAR = 'h1C;
  localparam page_offset_t GLB_BANK_SWITCH = 'h20;
  localparam page_offset_t GLB_ECC_UNCORR = 'h24;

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
  localparam page_offset_t TBL_CMD_OFF = 'h00;
  localparam page_offset_t TBL_INDEX_OFF = 'h04;
  localparam page_offset_t TBL_STATUS_OFF = 'h08;
  localparam page_offset_t TBL_WDATA_OFF = 'h40;
  localparam page_offset_t TBL_RDATA_OFF = 'hA0;

  // Word number within the page
  localparam int TBL_WORD_W = PAGE_OFFSET_W - WORD_LSB;

  // Bank switch and counter clear act on bit 0 of the written word
  localparam int GLB_ACTION_BIT = 0;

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

  // ===========================================================================
  // Counters and error log
  // ===========================================================================
  localparam int COUNTER_W = 32;
  localparam int NUM_EVENTS = $bits(frame_events_t);
  localparam int STAGE_COUNTERS = 4;
  localparam int NUM_COUNTERS = NUM_EVENTS + STAGE_COUNTERS * NUM_STAGES;

  // Frame counters sit in the first 128 bytes of the block. Stage counters
  // sit at 0x0880 + 16 * stage in groups of four words, hit and miss for EM
  // and TCM.
  localparam int FRAME_AREA_W = 7;
  localparam int COUNTER_GROUP_LSB = WORD_LSB + $clog2(STAGE_COUNTERS);
  localparam int COUNTER_GROUP_W = BLOCK_OFFSET_W - COUNTER_GROUP_LSB;
  localparam logic [COUNTER_GROUP_W-1:0] STAGE_COUNTER_BLOCK = 'h08;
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

  // Four words per RAM
  localparam int ECC_FIELD_W = 2;
  localparam int ECC_ENTRY_LSB = WORD_LSB + ECC_FIELD_W;
  localparam int ECC_RAM_W = BLOCK_OFFSET_W - ECC_ENTRY_LSB;

  localparam logic [ECC_FIELD_W-1:0] ECC_REG_CORR = 2'd0;
  localparam logic [ECC_FIELD_W-1:0] ECC_REG_UNCORR = 2'd1;
  localparam logic [ECC_FIELD_W-1:0] ECC_REG_ADDR = 2'd2;
  localparam logic [ECC_FIELD_W-1:0] ECC_REG_INFO = 2'd3;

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
