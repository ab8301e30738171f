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
  // Stage registers
  // ===========================================================================
  localparam int REG_WORDS = int'(RB_STAGE_SZ) / 4;
  localparam int REG_WORD_W = $clog2(REG_WORDS);

  // Word numbers within the stage page
  localparam int REG_STAGE_CTRL = 'h00 / 4;
  localparam int REG_EM_KEY_SEL = 'h04 / 4;
  localparam int REG_EM_KEY_MASK = 'h08 / 4;
  localparam int REG_TCM_KEY_SEL = 'h18 / 4;
  localparam int REG_TCM_KEY_MASK = 'h1C / 4;
  localparam int REG_SAL_CTRL = 'h2C / 4;
  localparam int REG_DEFAULT_ACTION = 'h30 / 4;
  localparam int REG_DEFAULT_DATA = 'h34 / 4;
  localparam int REG_SAL_INSTR = 'h80 / 4;

  localparam int SAL_INSTR_W = $bits(sal_instr_t);
  localparam int SAL_INSTR_SEL_W = $clog2(SAL_INSTRS);
  localparam int SAL_PRED_W = $clog2(8);

  // Writable bits of each word, zero where no register is placed
  function automatic logic [CONT_W-1:0] reg_field_mask(input int word);
    if (word == REG_STAGE_CTRL) return 32'h0000_0001;
    if (word == REG_EM_KEY_SEL || word == REG_TCM_KEY_SEL) return 32'h7F7F_7F7F;
    if (word >= REG_EM_KEY_MASK && word < REG_EM_KEY_MASK + KEY_WORDS) return 32'hFFFF_FFFF;
    if (word >= REG_TCM_KEY_MASK && word < REG_TCM_KEY_MASK + KEY_WORDS) return 32'hFFFF_FFFF;
    if (word == REG_SAL_CTRL) return 32'h0F7F_007F;
    if (word == REG_DEFAULT_ACTION) return 32'h0000_001F;
    if (word >= REG_DEFAULT_DATA && word < REG_DEFAULT_DATA + DATA_WORDS) return 32'hFFFF_FFFF;
    if (word >= REG_SAL_INSTR && word < REG_SAL_INSTR + 2 * SAL_INSTRS) begin
      return ((word - REG_SAL_INSTR) % 2 == 0) ? 32'hFFFF_FFFF :
          32'((64'd1 << (SAL_INSTR_W - CONT_W)) - 1);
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
