// =============================================================================
// mi_tmd_pkg.sv : telemetry unit sizes, fields and registers
// =============================================================================

package mi_tmd_pkg;
  import mi_pkg::*;

  // ===========================================================================
  // Register fields
  // ===========================================================================
  localparam int WORD_W     = 32;
  localparam int K_W        = 4;
  localparam int INTERVAL_W = 24;
  localparam int USER_W     = CONT_IDX_W;
  localparam int BITMAP_W   = 16;

  localparam logic [INTERVAL_W-1:0] UTIL_INTERVAL_RESET = INTERVAL_W'(32'h1_0000);
  localparam logic [    USER_W-1:0] USER_CONT_RESET     = '1;
  localparam logic [     LEN_W-1:0] MTU_RESET_VALUE     = LEN_W'(MTU_RESET);

  typedef struct packed {
    logic [WORD_W-1:0]                node_id;
    logic [K_W-1:0]                   qavg_k;
    logic [K_W-1:0]                   util_k;
    logic [INTERVAL_W-1:0]            util_interval;
    logic [USER_W-1:0]                user_cont;
    logic [BITMAP_W-1:0]              report_bitmap;
    logic [NUM_LPORTS-1:0]            sink_ports;
    logic [NUM_LPORTS-1:0][LEN_W-1:0] mtu;
  } tmd_regs_t;

  // Register numbers: seven single registers, then the MTU of local port p as
  // register MTU_FIRST + p, so the port is the low bits of the number
  localparam int NUM_SINGLE   = 7;
  localparam int MTU_FIRST    = 1 << LPORT_W;
  localparam int NUM_REGS     = 2 * MTU_FIRST;
  localparam int REG_INDEX_W  = $clog2(NUM_REGS);
  localparam int REG_STRIDE   = 4;
  localparam int MTU_ADDR_OFF = 'h20;

  typedef enum logic [REG_INDEX_W-1:0] {
    REG_NODE_ID       = REG_INDEX_W'(0),
    REG_QAVG_K        = REG_INDEX_W'(1),
    REG_UTIL_K        = REG_INDEX_W'(2),
    REG_UTIL_INTERVAL = REG_INDEX_W'(3),
    REG_USER_CONT     = REG_INDEX_W'(4),
    REG_REPORT_BITMAP = REG_INDEX_W'(5),
    REG_SINK_PORTS    = REG_INDEX_W'(6)
  } reg_e;

  // ===========================================================================
  // Averages
  // ===========================================================================
  // Both averages carry eight fraction bits. A port count holds one interval
  // of full beats, BEAT_BYTES * (2^INTERVAL_W - 1) bytes at most.
  localparam int FRAC_W       = 8;
  localparam int AVG_W        = DEPTH_W + FRAC_W;
  localparam int UTIL_COUNT_W = INTERVAL_W + $clog2(BEAT_BYTES);
  localparam int UTIL_W       = UTIL_COUNT_W + FRAC_W;

  // ===========================================================================
  // Shim and telemetry header fields
  // ===========================================================================
  localparam int SHIM_TYPE_LSB = 28;
  localparam int SHIM_TYPE_W   = 4;
  localparam int SHIM_LEN_LSB  = 16;
  localparam int TEL_VER_LSB   = 28;
  localparam int TEL_VER_W     = 4;
  localparam int TEL_E_BIT     = 25;
  localparam int TEL_M_BIT     = 24;
  localparam int HOP_ML_LSB    = 8;
  localparam int HOP_ML_W      = 5;
  localparam int RHC_W         = 8;
  localparam int BITMAP_LSB    = 16;

  // Insertion or sink outcome and field edits of one frame
  typedef struct packed {
    logic                insert;
    logic [MD_CNT_W-1:0] words;
    logic                tel_edit;
    logic                hop_exceeded;
    logic                mtu_exceeded;
    logic                tel_mismatch;
    logic                sink;
    logic                sink_err;
    logic [WORD_W-1:0]   shim_new;
    logic [WORD_W-1:0]   tel0_new;
  } tel_decision_t;

  // ===========================================================================
  // Metadata word fields
  // ===========================================================================
  localparam int LAT_W         = 32;
  localparam int QUEUE_DEPTH_W = 24;
  localparam int QUEUE_PAD_W   = WORD_W - QID_W - QUEUE_DEPTH_W;

endpackage
