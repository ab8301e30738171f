// =============================================================================
// mi_stage_pkg.sv : match-action stage timing, registers and helpers
// =============================================================================

package mi_stage_pkg;

  import mi_pkg::*;

  // ===========================================================================
  // Stage timing (cycles after the slot is on i_slot)
  // ===========================================================================
  localparam int MATCH_LAT = 4;
  localparam int CYC_KEY = 0;
  localparam int CYC_LOOKUP = 1;
  localparam int CYC_RESULT = CYC_LOOKUP + MATCH_LAT;
  localparam int CYC_OPS = CYC_RESULT + 1;
  localparam int CYC_EXEC = CYC_OPS + 1;
  localparam int CYC_OUT = STAGE_LAT;

  // The stateful ALU reads in the lookup cycle and executes with the operations
  localparam int SAL_RD_TO_EX = CYC_EXEC - CYC_LOOKUP;

  // ===========================================================================
  // Source space
  // ===========================================================================
  localparam int SRC_SPACE = 1 << SRC_W;
  localparam int KEY_WORDS = KEY_W / CONT_W;
  localparam int DATA_WORDS = ACT_DATA_W / CONT_W;
  localparam int HDR_PER_WORD = CONT_W / WIN_OFF_W;

  typedef logic [SRC_SPACE-1:0][CONT_W-1:0] src_space_t;
  typedef logic [NUM_CONT-1:0][CONT_W-1:0] hv_t;

  // MD_STATUS bits
  localparam int STATUS_SB_ERR = 0;
  localparam int STATUS_RUNT = 1;
  localparam int STATUS_BAD_KEEP = 2;
  localparam int STATUS_TRUNCATED = 3;
  localparam int STATUS_PARSE_ERR = 4;
  localparam int STATUS_SHIM_FOUND = 5;
  localparam int STATUS_LEN_FROM_IP = 6;
  localparam int STATUS_LEN_UNKNOWN = 7;
  localparam int STATUS_STATE_LSB = 8;
  localparam int STATUS_BANK = 16;
  localparam int STATUS_GIANT = 17;

  // Containers, then the metadata words, zero above MD_CTRL. The frame tag
  // is not in the source space.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic src_space_t source_space(input hv_t hv, input meta_t meta, input ctrl_t ctrl);
    /* verilator lint_on UNUSEDSIGNAL */
    src_space_t words;
    words = '0;
    for (int c = 0; c < NUM_CONT; c++) begin
      words[c] = hv[c];
    end
    words[MD_PORTS]                                = {meta.sb.ig_port, meta.sb.eg_port};
    words[MD_QID]                                  = CONT_W'(meta.sb.qid);
    words[MD_ENQ_DEPTH]                            = CONT_W'(meta.sb.enq_depth);
    words[MD_DEQ_DEPTH]                            = CONT_W'(meta.sb.deq_depth);
    words[MD_IG_TS_HI]                             = CONT_W'(meta.sb.ig_ts[TS_W-1:CONT_W]);
    words[MD_IG_TS_LO]                             = meta.sb.ig_ts[CONT_W-1:0];
    words[MD_LENGTH]                               = CONT_W'(meta.frame_len);
    words[MD_STATUS][STATUS_SB_ERR]                = meta.rx.sb_err;
    words[MD_STATUS][STATUS_RUNT]                  = meta.rx.runt;
    words[MD_STATUS][STATUS_BAD_KEEP]              = meta.rx.bad_keep;
    words[MD_STATUS][STATUS_TRUNCATED]             = meta.prs.truncated;
    words[MD_STATUS][STATUS_PARSE_ERR]             = meta.prs.parse_err;
    words[MD_STATUS][STATUS_SHIM_FOUND]            = meta.prs.shim_found;
    words[MD_STATUS][STATUS_LEN_FROM_IP]           = meta.len_from_ip;
    words[MD_STATUS][STATUS_LEN_UNKNOWN]           = meta.len_unknown;
    words[MD_STATUS][STATUS_STATE_LSB+:PG_STATE_W] = meta.prs.final_state;
    words[MD_STATUS][STATUS_BANK]                  = meta.bank;
    words[MD_STATUS][STATUS_GIANT]                 = meta.rx.giant;
    for (int i = 0; i < NUM_INST; i++) begin
      int word;
      logic [$clog2(CONT_W)-1:0] lsb;
      word = int'(MD_HDR_OFF0) + i / HDR_PER_WORD;
      lsb = $clog2(CONT_W)'((i % HDR_PER_WORD) * WIN_OFF_W);
      words[MD_HDR_VALID][i] = meta.hdr[i].valid;
      words[word][lsb+:WIN_OFF_W] = meta.hdr[i].offset;
    end
    words[MD_SHIM] = meta.shim;
    words[MD_TEL0] = meta.tel0;
    words[MD_TEL1] = meta.tel1;
    words[MD_CTRL] = CONT_W'(ctrl);
    return words;
  endfunction

  function automatic logic [CONT_W-1:0] operand_value(
      input src_space_t words, input logic [ACT_DATA_W-1:0] data, input opnd_t opnd);
    case (opnd.kind)
      OPND_SRC:  return words[opnd.index];
      OPND_DATA: return data[opnd.index[$clog2(DATA_WORDS)-1:0]*CONT_W+:CONT_W];
      OPND_IMM:  return CONT_W'(opnd.index);
      default:   return '0;
    endcase
  endfunction

  // ===========================================================================
  // Predicates
  // ===========================================================================
  localparam ctrl_t CTRL_NONE = '0;
  localparam act_op_t ACT_OP_NONE = '0;
  localparam int PRED_BITS = $bits(CTRL_NONE.pred);
  localparam int PRED_SEL_W = $clog2(PRED_BITS);
  localparam int OP_PRED_W = $bits(ACT_OP_NONE.pred);
  localparam int OP_CODE_W = $bits(op_code_e);

  // ===========================================================================
  // Stage registers
  // ===========================================================================
  localparam int REG_STRIDE = 4;
  localparam int REG_WORDS = int'(RB_STAGE_SZ) / REG_STRIDE;
  localparam int REG_WORD_W = $clog2(REG_WORDS);

  // Word numbers within the stage page
  localparam int REG_STAGE_CTRL = 'h00 / REG_STRIDE;
  localparam int REG_EM_KEY_SEL = 'h04 / REG_STRIDE;
  localparam int REG_EM_KEY_MASK = 'h08 / REG_STRIDE;
  localparam int REG_TCM_KEY_SEL = 'h18 / REG_STRIDE;
  localparam int REG_TCM_KEY_MASK = 'h1C / REG_STRIDE;
  localparam int REG_SAL_CTRL = 'h2C / REG_STRIDE;
  localparam int REG_DEFAULT_ACTION = 'h30 / REG_STRIDE;
  localparam int REG_DEFAULT_DATA = 'h34 / REG_STRIDE;
  localparam int REG_SAL_INSTR = 'h80 / REG_STRIDE;

  localparam int SAL_INSTR_W = $bits(sal_instr_t);
  localparam int SAL_INSTR_SEL_W = $clog2(SAL_INSTRS);
  localparam int SAL_PRED_W = PRED_SEL_W;

  // Field positions
  localparam int STAGE_CTRL_ENABLE = 0;
  localparam int KEY_SEL_STRIDE = 8;
  localparam int SAL_CTRL_INDEX_LSB = 0;
  localparam int SAL_CTRL_DST_LSB = 16;
  localparam int SAL_CTRL_OUT_EN = 22;
  localparam int SAL_CTRL_PRED_BIT_LSB = 24;
  localparam int SAL_CTRL_PRED_EN = 27;

  localparam logic [CONT_W-1:0] FULL_WORD = '1;
  localparam logic [CONT_W-1:0] SAL_INSTR_HI_MASK = CONT_W'((64'd1 << (SAL_INSTR_W - CONT_W)) - 1);

  function automatic logic [CONT_W-1:0] key_sel_mask();
    logic [CONT_W-1:0] mask;
    mask = '0;
    for (int k = 0; k < KEY_WORDS; k++) begin
      mask[KEY_SEL_STRIDE*k+:SRC_W] = '1;
    end
    return mask;
  endfunction

  function automatic logic [CONT_W-1:0] sal_ctrl_mask();
    logic [CONT_W-1:0] mask;
    mask                                    = '0;
    mask[SAL_CTRL_INDEX_LSB+:SRC_W]         = '1;
    mask[SAL_CTRL_DST_LSB+:CONT_IDX_W]      = '1;
    mask[SAL_CTRL_OUT_EN]                   = 1'b1;
    mask[SAL_CTRL_PRED_BIT_LSB+:SAL_PRED_W] = '1;
    mask[SAL_CTRL_PRED_EN]                  = 1'b1;
    return mask;
  endfunction

  // Writable bits of each word, zero where no register is placed
  function automatic logic [CONT_W-1:0] reg_field_mask(input int word);
    if (word == REG_STAGE_CTRL) return CONT_W'(1) << STAGE_CTRL_ENABLE;
    if (word == REG_EM_KEY_SEL || word == REG_TCM_KEY_SEL) return key_sel_mask();
    if (word >= REG_EM_KEY_MASK && word < REG_EM_KEY_MASK + KEY_WORDS) return FULL_WORD;
    if (word >= REG_TCM_KEY_MASK && word < REG_TCM_KEY_MASK + KEY_WORDS) return FULL_WORD;
    if (word == REG_SAL_CTRL) return sal_ctrl_mask();
    if (word == REG_DEFAULT_ACTION) return CONT_W'((1 << ACT_NUM_W) - 1);
    if (word >= REG_DEFAULT_DATA && word < REG_DEFAULT_DATA + DATA_WORDS) return FULL_WORD;
    if (word >= REG_SAL_INSTR && word < REG_SAL_INSTR + 2 * SAL_INSTRS) begin
      return ((word - REG_SAL_INSTR) % 2 == 0) ? FULL_WORD : SAL_INSTR_HI_MASK;
    end
    return '0;
  endfunction

  typedef struct packed {
    logic                  pred_enable;
    logic [SAL_PRED_W-1:0] pred_bit;
    logic                  out_enable;
    logic [CONT_IDX_W-1:0] out_cont;
    logic [SRC_W-1:0]      index_src;
  } sal_ctrl_t;

  typedef logic [KEY_WORDS-1:0][SRC_W-1:0] key_sel_t;

  typedef struct packed {
    logic                        enable;
    key_sel_t                    em_sel;
    logic [KEY_W-1:0]            em_mask;
    key_sel_t                    tcm_sel;
    logic [KEY_W-1:0]            tcm_mask;
    sal_ctrl_t                   sal_ctrl;
    logic [ACT_NUM_W-1:0]        default_action;
    logic [ACT_DATA_W-1:0]       default_data;
    sal_instr_t [SAL_INSTRS-1:0] sal_instr;
  } stage_cfg_t;

  // ===========================================================================
  // Maintenance data layouts
  // ===========================================================================
  localparam int ACT_SAL_WORD = 16;
  localparam int ACT_SAL_LSB = ACT_SAL_WORD * CONT_W;
  localparam int ACT_OPS_W = NUM_OPS * OP_W;
  localparam int SAL_LO_WORD = 0;
  localparam int SAL_HI_WORD = 1;

  // Exact-match banks
  localparam int EM_BANKS = 2;

  // Exact-match data: key, action data, action number and valid bit, each
  // from the start of a word
  localparam int EM_DATA_KEY_LSB = 0;
  localparam int EM_DATA_ADATA_LSB = KEY_W;
  localparam int EM_DATA_ACTION_LSB = KEY_W + ACT_DATA_W;
  localparam int EM_DATA_VALID_BIT = EM_DATA_ACTION_LSB + CONT_W - 1;

  // Ternary entry: value, mask and valid bit. Ternary result: action data and
  // action number.
  localparam int TCM_DATA_VALUE_LSB = 0;
  localparam int TCM_DATA_MASK_LSB = KEY_W;
  localparam int TCM_DATA_VALID_BIT = 2 * KEY_W + CONT_W - 1;
  localparam int TCM_DATA_ADATA_LSB = 0;
  localparam int TCM_DATA_ACTION_LSB = ACT_DATA_W;

  // A table access completes. A write returns no error bits and a read
  // returns its data.
  function automatic maint_t maint_complete(input maint_t request, input logic single,
                                            input logic double_error,
                                            input logic [MAINT_DATA_W-1:0] words);
    maint_t result;
    result            = request;
    result.done       = 1'b1;
    result.ecc_single = (request.op != MOP_WRITE) && single;
    result.ecc_double = (request.op != MOP_WRITE) && double_error;
    if (request.op == MOP_READ) begin
      result.data = words;
    end
    return result;
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic em_entry_t em_entry_from_words(input logic [MAINT_DATA_W-1:0] words);
    /* verilator lint_on UNUSEDSIGNAL */
    em_entry_t entry;
    entry.key    = words[EM_DATA_KEY_LSB+:KEY_W];
    entry.data   = words[EM_DATA_ADATA_LSB+:ACT_DATA_W];
    entry.action = words[EM_DATA_ACTION_LSB+:ACT_NUM_W];
    entry.valid  = words[EM_DATA_VALID_BIT];
    return entry;
  endfunction

  function automatic logic [MAINT_DATA_W-1:0] words_from_em_entry(input em_entry_t entry);
    logic [MAINT_DATA_W-1:0] words;
    words                                = '0;
    words[EM_DATA_KEY_LSB+:KEY_W]        = entry.key;
    words[EM_DATA_ADATA_LSB+:ACT_DATA_W] = entry.data;
    words[EM_DATA_ACTION_LSB+:ACT_NUM_W] = entry.action;
    words[EM_DATA_VALID_BIT]             = entry.valid;
    return words;
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic tcm_entry_t tcm_entry_from_words(input logic [MAINT_DATA_W-1:0] words);
    /* verilator lint_on UNUSEDSIGNAL */
    tcm_entry_t entry;
    entry.value = words[TCM_DATA_VALUE_LSB+:KEY_W];
    entry.mask  = words[TCM_DATA_MASK_LSB+:KEY_W];
    entry.valid = words[TCM_DATA_VALID_BIT];
    return entry;
  endfunction

  function automatic logic [MAINT_DATA_W-1:0] words_from_tcm_entry(input tcm_entry_t entry);
    logic [MAINT_DATA_W-1:0] words;
    words                            = '0;
    words[TCM_DATA_VALUE_LSB+:KEY_W] = entry.value;
    words[TCM_DATA_MASK_LSB+:KEY_W]  = entry.mask;
    words[TCM_DATA_VALID_BIT]        = entry.valid;
    return words;
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic tcm_result_t tcm_result_from_words(input logic [MAINT_DATA_W-1:0] words);
    /* verilator lint_on UNUSEDSIGNAL */
    tcm_result_t result;
    result.data   = words[TCM_DATA_ADATA_LSB+:ACT_DATA_W];
    result.action = words[TCM_DATA_ACTION_LSB+:ACT_NUM_W];
    return result;
  endfunction

  function automatic logic [MAINT_DATA_W-1:0] words_from_tcm_result(input tcm_result_t result);
    logic [MAINT_DATA_W-1:0] words;
    words                                 = '0;
    words[TCM_DATA_ADATA_LSB+:ACT_DATA_W] = result.data;
    words[TCM_DATA_ACTION_LSB+:ACT_NUM_W] = result.action;
    return words;
  endfunction

  function automatic logic [MAINT_DATA_W-1:0] words_from_sal(input logic [2*CONT_W-1:0] value);
    logic [MAINT_DATA_W-1:0] words;
    words                             = '0;
    words[SAL_LO_WORD*CONT_W+:CONT_W] = value[CONT_W-1:0];
    words[SAL_HI_WORD*CONT_W+:CONT_W] = value[2*CONT_W-1:CONT_W];
    return words;
  endfunction

  function automatic act_prog_t prog_from_words(input logic [MAINT_DATA_W-1:0] words);
    act_prog_t prog;
    prog.ops        = words[ACT_OPS_W-1:0];
    prog.sal_instr  = words[ACT_SAL_LSB+:SAL_INSTR_SEL_W];
    prog.sal_enable = words[ACT_SAL_LSB+SAL_INSTR_SEL_W];
    return prog;
  endfunction

  function automatic logic [MAINT_DATA_W-1:0] words_from_prog(input act_prog_t prog);
    logic [MAINT_DATA_W-1:0] words;
    words                               = '0;
    words[ACT_OPS_W-1:0]                = prog.ops;
    words[ACT_SAL_LSB+:SAL_INSTR_SEL_W] = prog.sal_instr;
    words[ACT_SAL_LSB+SAL_INSTR_SEL_W]  = prog.sal_enable;
    return words;
  endfunction

endpackage
