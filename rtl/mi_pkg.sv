// =============================================================================
// mi_pkg.sv : Marshal-INT sizes, formats and unit interfaces
// =============================================================================

package mi_pkg;

  // ===========================================================================
  // Configuration
  // ===========================================================================
  // MI_REDUCED selects the small configuration used for layout and formal.
`ifdef MI_REDUCED
  localparam int NUM_STAGES     = 1;
  localparam int NUM_CONT       = 16;
  localparam int NUM_OPS        = 4;
  localparam int EM_ROWS        = 16;
  localparam int TCM_ENTRIES    = 8;
  localparam int ACT_PROGS      = 8;
  localparam int SAL_WORDS      = 64;
  localparam int FW_RECORDS     = 256;
  localparam int DL_BEATS       = 64;
  localparam int HRF_DEPTH      = 64;
  localparam int SIDE_DEPTH     = 16;
  localparam int PG_ENTRIES     = 16;
  localparam int PRS_STEPS      = 6;
  localparam int NUM_INST       = 8;
  localparam int RPT_FIFO_BEATS = 16;
`else
  localparam int NUM_STAGES     = 6;
  localparam int NUM_CONT       = 64;
  localparam int NUM_OPS        = 16;
  localparam int EM_ROWS        = 512;
  localparam int TCM_ENTRIES    = 64;
  localparam int ACT_PROGS      = 32;
  localparam int SAL_WORDS      = 16384;
  localparam int FW_RECORDS     = 65536;
  localparam int DL_BEATS       = 256;
  localparam int HRF_DEPTH      = 128;
  localparam int SIDE_DEPTH     = 64;
  localparam int PG_ENTRIES     = 64;
  localparam int PRS_STEPS      = 12;
  localparam int NUM_INST       = 16;
  localparam int RPT_FIFO_BEATS = 32;
`endif

  // ===========================================================================
  // Bus and frame
  // ===========================================================================
  localparam int DATA_W      = 1024;
  localparam int BEAT_BYTES  = DATA_W / 8;
  localparam int KEEP_W      = BEAT_BYTES;
  localparam int WIN_BYTES   = 256;
  localparam int WIN_W       = WIN_BYTES * 8;
  localparam int WIN_BEATS   = WIN_BYTES / BEAT_BYTES;
  localparam int WIN_OFF_W   = $clog2(WIN_BYTES);
  localparam int LEN_W       = 14;
  localparam int RUNT_RESET  = 60;
  localparam int GIANT_RESET = 9216;
  localparam int MTU_RESET   = 9216;
  localparam int KEEP_CNT_W  = $clog2(KEEP_W + 1);
  localparam int TAG_W       = 16;

  // Bytes kept by a keep vector, summed as a balanced tree
  function automatic logic [KEEP_CNT_W-1:0] keep_count(input logic [KEEP_W-1:0] keep);
    logic [KEEP_W-1:0][KEEP_CNT_W-1:0] level;
    for (int i = 0; i < KEEP_W; i++) begin
      level[i] = KEEP_CNT_W'(keep[i]);
    end
    for (int width = KEEP_W; width > 1; width = width / 2) begin
      for (int i = 0; i < width / 2; i++) begin
        level[i] = level[2*i] + level[2*i+1];
      end
    end
    return level[0];
  endfunction

  // ===========================================================================
  // Helpers
  // ===========================================================================
  // Low byte lanes below a count
  function automatic logic [KEEP_W-1:0] lanes_below(input logic [KEEP_CNT_W-1:0] count);
    return (KEEP_W'(1) << count) - 1'b1;
  endfunction

  function automatic logic [DATA_W-1:0] bytes_of(input logic [KEEP_W-1:0] lanes);
    logic [DATA_W-1:0] mask;
    for (int i = 0; i < KEEP_W; i++) begin
      mask[8*i+:8] = {8{lanes[i]}};
    end
    return mask;
  endfunction

  // ===========================================================================
  // Sideband and time
  // ===========================================================================
  localparam int PORT_W     = 16;
  localparam int QID_W      = 6;
  localparam int NUM_QUEUES = 1 << QID_W;
  localparam int DEPTH_W    = 21;
  localparam int TS_W       = 48;
  localparam int TIME_W     = 64;
  localparam int NUM_LPORTS = 8;
  localparam int LPORT_W    = $clog2(NUM_LPORTS);

  typedef struct packed {
    logic [PORT_W-1:0]  ig_port;
    logic [PORT_W-1:0]  eg_port;
    logic [QID_W-1:0]   qid;
    logic [DEPTH_W-1:0] enq_depth;
    logic [DEPTH_W-1:0] deq_depth;
    logic [TS_W-1:0]    ig_ts;
    logic               err;
  } sideband_t;

  // ===========================================================================
  // Header vector and metadata
  // ===========================================================================
  localparam int CONT_W     = 32;
  localparam int CONT_IDX_W = 6;
  localparam int HV_W       = NUM_CONT * CONT_W;
  localparam int SRC_W      = 7;
  localparam int MD_BASE    = 64;
  localparam int INST_W     = $clog2(NUM_INST);

  // Report collectors and the reason bit field of a report request
  localparam int NUM_COLLECTORS = 4;
  localparam int COLL_W         = $clog2(NUM_COLLECTORS);
  localparam int RSN_W          = 12;

  // Source space above the containers, one 32-bit word each
  typedef enum logic [SRC_W-1:0] {
    MD_PORTS     = 7'd64,
    MD_QID       = 7'd65,
    MD_ENQ_DEPTH = 7'd66,
    MD_DEQ_DEPTH = 7'd67,
    MD_IG_TS_HI  = 7'd68,
    MD_IG_TS_LO  = 7'd69,
    MD_LENGTH    = 7'd70,
    MD_STATUS    = 7'd71,
    MD_HDR_VALID = 7'd72,
    MD_HDR_OFF0  = 7'd73,
    MD_HDR_OFF1  = 7'd74,
    MD_HDR_OFF2  = 7'd75,
    MD_HDR_OFF3  = 7'd76,
    MD_SHIM      = 7'd77,
    MD_TEL0      = 7'd78,
    MD_TEL1      = 7'd79,
    MD_CTRL      = 7'd80
  } md_word_e;

  // Header classes the deparser acts on
  typedef enum logic [2:0] {
    HC_OTHER = 3'd0,
    HC_IPV4  = 3'd1,
    HC_IPV6  = 3'd2,
    HC_UDP   = 3'd3,
    HC_TCP   = 3'd4,
    HC_SHIM  = 3'd5,
    HC_TEL   = 3'd6
  } hdr_class_e;

  typedef struct packed {
    logic                 valid;
    hdr_class_e           hclass;
    logic [WIN_OFF_W-1:0] offset;
  } hdr_inst_t;

  typedef struct packed {
    logic                 valid;
    logic [WIN_OFF_W-1:0] offset;
    logic [3:0]           byte_mask;
  } cont_loc_t;

  // Early receive errors; an abort before the slot counts as bad_keep
  typedef struct packed {
    logic giant;
    logic bad_keep;
    logic runt;
    logic sb_err;
  } rx_flags_t;

  typedef struct packed {
    logic       shim_found;
    logic       truncated;
    logic       parse_err;
    logic [7:0] final_state;
  } prs_status_t;

  // Read-only per-frame metadata
  typedef struct packed {
    sideband_t                  sb;
    logic [LEN_W-1:0]           frame_len;
    logic                       len_from_ip;
    logic                       len_unknown;
    rx_flags_t                  rx;
    prs_status_t                prs;
    hdr_inst_t [NUM_INST-1:0]   hdr;
    logic [WIN_OFF_W-1:0]       shim_off;
    logic [31:0]                shim;
    logic [31:0]                tel0;
    logic [31:0]                tel1;
    logic                       bank;
    logic [TAG_W-1:0]           tag;
  } meta_t;

  // Writable control word (MD_CTRL bits 12:0)
  typedef struct packed {
    logic              sink;
    logic              fw_enable;
    logic              ins_disable;
    logic [COLL_W-1:0] collector;
    logic [7:0]        pred;
  } ctrl_t;

  localparam int CTRL_W = $bits(ctrl_t);

  // ===========================================================================
  // Parse graph and container map
  // ===========================================================================
  localparam int PG_STATE_W     = 8;
  localparam int PG_LOOKAHEAD_W = 32;
  localparam int PG_KEY_W       = PG_STATE_W + 2 + PG_LOOKAHEAD_W;
  localparam int PG_OFF_W       = 8;
  localparam int PG_LEN_BYTE_W  = 8;
  localparam int PG_LEN_SHIFT_W = 3;
  localparam int PG_LEN_SCALE_W = 3;
  localparam int PG_ACCEPT      = 0;
  localparam int CMAP_WORD_W    = 6;
  localparam int CONT_BYTES     = CONT_W / 8;

  typedef struct packed {
    logic [PG_STATE_W-1:0]     state;
    logic                      dscp_match;
    logic                      port_match;
    logic [PG_LOOKAHEAD_W-1:0] lookahead;
  } pg_key_t;

  // What a matching entry does
  typedef struct packed {
    logic [PG_STATE_W-1:0]     next_state;
    logic [PG_OFF_W-1:0]       next_key_off;
    logic [PG_OFF_W-1:0]       next_len_off;
    logic [INST_W-1:0]         inst;
    hdr_class_e                hclass;
    logic [PG_LEN_BYTE_W-1:0]  len_base;
    logic [PG_LEN_BYTE_W-1:0]  len_mask;
    logic [PG_LEN_SHIFT_W-1:0] len_shift;
    logic [PG_LEN_SCALE_W-1:0] len_scale;
  } pg_action_t;

  typedef struct packed {
    logic       valid;
    pg_key_t    value;
    pg_key_t    mask;
    pg_action_t action;
  } pg_entry_t;

  typedef struct packed {
    logic                   valid;
    logic [INST_W-1:0]      inst;
    logic [CMAP_WORD_W-1:0] word;
    logic [CONT_BYTES-1:0]  byte_mask;
  } cmap_entry_t;

  // ===========================================================================
  // Telemetry formats
  // ===========================================================================
  localparam int MD_MAX_WORDS = 12;
  localparam int MD_CNT_W     = 4;
  localparam int SHIM_BYTES   = 4;
  localparam int TEL_BYTES    = 8;
  localparam int SHIM_TYPE_MD = 1;
  localparam int TEL_VERSION  = 1;

  // Instruction bitmap bits, most significant first on the wire
  localparam int BM_NODE_ID   = 15;
  localparam int BM_PORTS     = 14;
  localparam int BM_LATENCY   = 13;
  localparam int BM_QUEUE     = 12;
  localparam int BM_IG_TS     = 11;
  localparam int BM_EG_TS     = 10;
  localparam int BM_QAVG      = 9;
  localparam int BM_UTIL      = 8;
  localparam int BM_ENQ_DEPTH = 7;
  localparam int BM_USER      = 6;

  // Words added by one bitmap bit
  function automatic int unsigned bm_words(input int unsigned bit_index);
    case (bit_index)
      BM_IG_TS, BM_EG_TS: return 2;
      BM_NODE_ID, BM_PORTS, BM_LATENCY, BM_QUEUE, BM_QAVG, BM_UTIL, BM_ENQ_DEPTH, BM_USER: return 1;
      default: return 0;
    endcase
  endfunction

  // Report reasons
  localparam int RSN_LAT_BUCKET   = 0;
  localparam int RSN_DEPTH_BUCKET = 1;
  localparam int RSN_NEW_FLOW     = 2;
  localparam int RSN_EVICT        = 3;
  localparam int RSN_REFRESH      = 4;
  localparam int RSN_HYST_UP      = 5;
  localparam int RSN_HYST_DOWN    = 6;
  localparam int RSN_SINK         = 7;
  localparam int RPT_CLONE_BYTES  = 128;
  localparam int RPT_HDR_BYTES    = 16;
  localparam int RPT_TMPL_BYTES   = 42;
  localparam int RPT_VERSION      = 2;

  // A sink export clones the frame up to the end of its telemetry block: the
  // shim starts at most 12 bytes before the end of the window, and a block
  // holds at most 255 words.
  localparam int SHIM_LEN_W       = 8;
  localparam int BLOCK_MAX_BYTES  = ((1 << SHIM_LEN_W) - 1) * 4;
  localparam int RPT_CLONE_MAX    = WIN_BYTES - SHIM_BYTES - TEL_BYTES + BLOCK_MAX_BYTES;
  localparam int CLONE_BYTES_W    = $clog2(RPT_CLONE_MAX + 1);
  localparam int BLOCK_END_W      = $clog2(RPT_CLONE_MAX + 1);
  localparam int RPT_MAX_BYTES    = RPT_TMPL_BYTES + RPT_HDR_BYTES + MD_MAX_WORDS * 4 + RPT_CLONE_MAX;
  localparam int RPT_MAX_BEATS    = (RPT_MAX_BYTES + BEAT_BYTES - 1) / BEAT_BYTES;
  localparam int RPT_BEATS_W      = $clog2(RPT_MAX_BEATS + 1);

  // ===========================================================================
  // Match-action tables
  // ===========================================================================
  localparam int KEY_W        = 128;
  localparam int ACT_NUM_W    = 5;
  localparam int ACT_DATA_W   = 128;
  localparam int EM_WAYS      = 5;
  localparam int EM_ROW_W     = $clog2(EM_ROWS);
  localparam int TCM_IDX_W    = $clog2(TCM_ENTRIES);
  localparam int ACT_IDX_W    = $clog2(ACT_PROGS);
  localparam int OP_W         = 32;
  localparam int SAL_IDX_W    = $clog2(SAL_WORDS);
  localparam int SAL_INSTRS   = 8;
  localparam int FW_WORDS     = FW_RECORDS / 4;
  localparam int FW_IDX_W     = $clog2(FW_RECORDS);
  localparam int FW_HASH_CONT = 12;

  // Exact-match table index: way, zero pad, row and bank
  localparam int EM_IDX_WAY_LSB = 0;
  localparam int EM_IDX_WAY_W   = 3;
  localparam int EM_IDX_PAD_LSB = 3;
  localparam int EM_IDX_PAD_W   = 4;
  localparam int EM_IDX_ROW_LSB = 7;
  localparam int EM_IDX_ROW_W   = 9;
  localparam int EM_IDX_BANK    = 16;

  localparam logic [31:0] EM_POLY0 = 32'h04C1_1DB7;
  localparam logic [31:0] EM_POLY1 = 32'h1EDC_6F41;
  localparam logic [31:0] FW_POLY  = 32'h04C1_1DB7;

  typedef struct packed {
    logic                  valid;
    logic [ACT_NUM_W-1:0]  action;
    logic [ACT_DATA_W-1:0] data;
    logic [KEY_W-1:0]      key;
  } em_entry_t;

  typedef struct packed {
    logic             valid;
    logic [KEY_W-1:0] mask;
    logic [KEY_W-1:0] value;
  } tcm_entry_t;

  typedef struct packed {
    logic [ACT_NUM_W-1:0]  action;
    logic [ACT_DATA_W-1:0] data;
  } tcm_result_t;

  // Container operation codes
  typedef enum logic [3:0] {
    OP_NOP  = 4'd0,
    OP_SET  = 4'd1,
    OP_COPY = 4'd2,
    OP_ADD  = 4'd3,
    OP_SUB  = 4'd4,
    OP_SHL  = 4'd5,
    OP_SHR  = 4'd6,
    OP_MIN  = 4'd7,
    OP_MAX  = 4'd8
  } op_code_e;

  // Operand kinds
  typedef enum logic [1:0] {
    OPND_SRC  = 2'd0,
    OPND_DATA = 2'd1,
    OPND_IMM  = 2'd2,
    OPND_ZERO = 2'd3
  } opnd_kind_e;

  typedef struct packed {
    opnd_kind_e       kind;
    logic [SRC_W-1:0] index;
  } opnd_t;

  // Predicate codes: 0 always, 1 hit, 2 miss, 8 + n predicate bit n
  typedef struct packed {
    logic [3:0]            pred;
    opnd_t                 b;
    opnd_t                 a;
    logic [CONT_IDX_W-1:0] dst;
    op_code_e              code;
  } act_op_t;

  typedef struct packed {
    logic                          sal_enable;
    logic [$clog2(SAL_INSTRS)-1:0] sal_instr;
    act_op_t [NUM_OPS-1:0]         ops;
  } act_prog_t;

  // Stateful ALU instruction
  typedef enum logic [2:0] {
    CMP_TRUE  = 3'd0,
    CMP_EQ    = 3'd1,
    CMP_NE    = 3'd2,
    CMP_LT    = 3'd3,
    CMP_GE    = 3'd4,
    CMP_GT    = 3'd5,
    CMP_LE    = 3'd6,
    CMP_FALSE = 3'd7
  } sal_cmp_e;

  typedef enum logic [2:0] {
    UPD_KEEP = 3'd0,
    UPD_SET  = 3'd1,
    UPD_ADD  = 3'd2,
    UPD_SUB  = 3'd3,
    UPD_MIN  = 3'd4,
    UPD_MAX  = 3'd5,
    UPD_ZERO = 3'd6
  } sal_upd_e;

  typedef enum logic [1:0] {
    OUT_OLD_LO = 2'd0,
    OUT_NEW_LO = 2'd1,
    OUT_OLD_HI = 2'd2,
    OUT_NEW_HI = 2'd3
  } sal_out_e;

  typedef struct packed {
    sal_out_e out_sel;
    sal_upd_e hi_false;
    sal_upd_e hi_true;
    opnd_t    hi_opnd;
    sal_upd_e lo_false;
    sal_upd_e lo_true;
    opnd_t    lo_opnd;
    sal_cmp_e cmp;
    opnd_t    cmp_opnd;
  } sal_instr_t;

  // ===========================================================================
  // Maintenance slots
  // ===========================================================================
  localparam int MAINT_WORDS  = 17;
  localparam int MAINT_DATA_W = MAINT_WORDS * 32;
  localparam int MAINT_IDX_W  = 17;

  typedef enum logic [3:0] {
    TBL_EM       = 4'd0,
    TBL_TCM      = 4'd1,
    TBL_TCM_RES  = 4'd2,
    TBL_ACT      = 4'd3,
    TBL_SAL      = 4'd4,
    TBL_FW_REC   = 4'd5,
    TBL_FW_QUEUE = 4'd6,
    TBL_BANK     = 4'd7
  } table_e;

  typedef enum logic [1:0] {
    MOP_READ  = 2'd0,
    MOP_WRITE = 2'd1,
    MOP_SCRUB = 2'd2
  } maint_op_e;

  typedef struct packed {
    maint_op_e               op;
    table_e                  table_id;
    logic [2:0]              stage;
    logic [MAINT_IDX_W-1:0]  index;
    logic [MAINT_DATA_W-1:0] data;
    logic                    done;
    logic                    ecc_single;
    logic                    ecc_double;
  } maint_t;

  // ===========================================================================
  // Header path
  // ===========================================================================
  typedef enum logic [1:0] {
    SLOT_EMPTY = 2'd0,
    SLOT_FRAME = 2'd1,
    SLOT_MAINT = 2'd2
  } slot_kind_e;

  // mi_rx to mi_prs
  typedef struct packed {
    slot_kind_e                  kind;
    maint_t                      maint;
    logic [WIN_W-1:0]            window;
    logic [$clog2(WIN_BYTES+1)-1:0] win_bytes;
    sideband_t                   sb;
    logic [LEN_W-1:0]            rx_len;
    logic                        len_final;
    rx_flags_t                   rx;
    logic [TAG_W-1:0]            tag;
  } rx_slot_t;

  // A slot body holds the header vector of a frame or the request of a
  // maintenance slot. The request sits in the low words, and in the reduced
  // configuration it is the wider of the two.
  localparam int MAINT_W    = $bits(maint_t);
  localparam int BODY_WORDS = (NUM_CONT > MAINT_W / CONT_W) ? NUM_CONT : MAINT_W / CONT_W + 1;
  localparam int BODY_W     = BODY_WORDS * CONT_W;

  typedef struct packed {
    logic [BODY_W-MAINT_W-1:0] spare;
    maint_t                    req;
  } maint_body_t;

  typedef union packed {
    logic [BODY_WORDS-1:0][CONT_W-1:0] hv;
    maint_body_t                       maint;
  } slot_body_t;

  // mi_prs through the stages to mi_tmd
  typedef struct packed {
    slot_kind_e                            kind;
    slot_body_t                            body;
    logic [NUM_CONT-1:0]                   dirty;
    meta_t                                 meta;
    ctrl_t                                 ctrl;
  } hp_slot_t;

  // Frame fields that no stage reads or writes, carried beside the header
  // path from mi_prs to the header-result FIFO. The tag is a copy that
  // checks the pairing.
  typedef struct packed {
    cont_loc_t [NUM_CONT-1:0]              loc;
    logic [TAG_W-1:0]                      tag;
  } hp_side_t;

  // mi_tmd and mi_fw result for one frame
  typedef struct packed {
    logic                                  insert;
    logic [MD_CNT_W-1:0]                   words;
    logic [MD_MAX_WORDS-1:0][31:0]         md;
    logic [MD_CNT_W-1:0]                   md_words;
    logic                                  tel_edit;
    logic [31:0]                           shim_new;
    logic [31:0]                           tel0_new;
    logic                                  report;
    logic [RSN_W-1:0]                      reasons;
    logic [COLL_W-1:0]                     collector;
    logic                                  sink;
    logic                                  sink_err;
  } tel_result_t;

  // Header-result FIFO entry
  typedef struct packed {
    logic [NUM_CONT-1:0][CONT_W-1:0]       hv;
    logic [NUM_CONT-1:0]                   dirty;
    cont_loc_t [NUM_CONT-1:0]              loc;
    meta_t                                 meta;
    tel_result_t                           tel;
  } hrf_entry_t;

  // Telemetry block of a frame, from the parser output to the deparser's
  // read-ahead
  typedef struct packed {
    logic                  found;
    logic [WIN_OFF_W-1:0]  shim_off;
    logic [SHIM_LEN_W-1:0] shim_len;
    logic [TAG_W-1:0]      tag;
  } block_info_t;

  // Delay line beat
  typedef struct packed {
    logic [DATA_W-1:0] data;
    logic [KEEP_W-1:0] keep;
    logic              last;
    logic              late_err;
  } dl_beat_t;

  // mi_dep to mi_rpt. The clone field holds the window as received. The
  // bytes of a longer clone follow as beats on a separate stream.
  typedef struct packed {
    logic [WIN_W-1:0]                      clone;
    logic [CLONE_BYTES_W-1:0]              clone_bytes;
    logic [MD_CNT_W-1:0]                   md_words;
    logic [MD_MAX_WORDS-1:0][31:0]         md;
    logic [RSN_W-1:0]                      reasons;
    logic [COLL_W-1:0]                     collector;
    sideband_t                             sb;
    logic [LEN_W-1:0]                      frame_len;
  } rpt_req_t;

  // ===========================================================================
  // Register bus
  // ===========================================================================
  localparam int RB_ADDR_W = 16;

  typedef struct packed {
    logic                 valid;
    logic                 write;
    logic [RB_ADDR_W-1:0] addr;
    logic [31:0]          wdata;
  } rb_req_t;

  typedef struct packed {
    logic        ack;
    logic        err;
    logic [31:0] rdata;
  } rb_rsp_t;

  // Request at mi_csr to answer back at mi_csr: the unit's request copy in
  // mi_top, the unit's own answer register and the answer register of mi_top
  localparam int RB_LAT = 3;

  // Block bases
  localparam logic [RB_ADDR_W-1:0] RB_GLOBAL   = 16'h0000;
  localparam logic [RB_ADDR_W-1:0] RB_RX       = 16'h0100;
  localparam logic [RB_ADDR_W-1:0] RB_TABLE    = 16'h0300;
  localparam logic [RB_ADDR_W-1:0] RB_TMD      = 16'h0400;
  localparam logic [RB_ADDR_W-1:0] RB_FW       = 16'h0500;
  localparam logic [RB_ADDR_W-1:0] RB_RPT      = 16'h0600;
  localparam logic [RB_ADDR_W-1:0] RB_COUNTERS = 16'h0800;
  localparam logic [RB_ADDR_W-1:0] RB_ECC      = 16'h0A00;
  localparam logic [RB_ADDR_W-1:0] RB_STAGE    = 16'h1000;
  localparam logic [RB_ADDR_W-1:0] RB_STAGE_SZ = 16'h0100;
  localparam logic [RB_ADDR_W-1:0] RB_PRS_BANK = 16'h2000;
  localparam logic [RB_ADDR_W-1:0] RB_PRS_SZ   = 16'h1000;

  // ===========================================================================
  // Status, counters and integrity
  // ===========================================================================
  typedef struct packed {
    logic        corrected;
    logic        uncorrected;
    logic [15:0] addr;
    logic [9:0]  syndrome;
  } ecc_event_t;

  // RAM numbers for the error log: stage s uses 5*s + n
  localparam int RAM_EM0       = 0;
  localparam int RAM_EM1       = 1;
  localparam int RAM_TCM_RES   = 2;
  localparam int RAM_ACT       = 3;
  localparam int RAM_SAL       = 4;
  localparam int RAMS_PER_STAGE = 5;
  localparam int RAM_FW        = RAMS_PER_STAGE * NUM_STAGES;
  localparam int NUM_RAMS      = RAM_FW + 1;

  // Event pulses counted by mi_csr, each unit drives its own fields
  typedef struct packed {
    logic rx_frame;
    logic rx_sb_err;
    logic rx_runt;
    logic rx_giant;
    logic rx_bad_keep;
    logic rx_sof_abort;
    logic rx_discard;
    logic truncated;
    logic parse_err;
    logic inserted;
    logic hop_exceeded;
    logic mtu_exceeded;
    logic tel_mismatch;
    logic tx_frame;
    logic rpt_sent;
    logic rpt_drop_token;
    logic rpt_drop_full;
    logic rpt_drop_off;
    logic sink_strip;
    logic sink_err;
  } frame_events_t;

  // Global control from mi_csr
  typedef struct packed {
    logic scrub_enable;
    logic rpt_enable;
    logic fw_enable;
  } global_ctrl_t;

  // ===========================================================================
  // Latencies (cycles)
  // ===========================================================================
  localparam int RX_LAT    = 2;
  localparam int PRS_LAT   = 27;
  localparam int STAGE_LAT = 8;
  localparam int TMD_LAT   = 5;
  localparam int FW_LAT    = 6;
  localparam int DEP_LAT   = 9;
  localparam int TIME_SAMPLE_LAT = RX_LAT + PRS_LAT + NUM_STAGES * STAGE_LAT;
  localparam int HP_LAT    = TIME_SAMPLE_LAT + FW_LAT;

  // Registered reset copies between i_rst_n and every unit
  localparam int RST_LAT = 2;

  // Sweep
  localparam int SWEEP_WORDS  = 16384;
  localparam int SWEEP_ADDR_W = $clog2(SWEEP_WORDS);

endpackage
