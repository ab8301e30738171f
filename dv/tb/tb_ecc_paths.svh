// ============================================================================
// tb_ecc_paths.svh : bit flips in the table RAM simulation arrays
// ============================================================================
// Included in tb_top. Every path from mi_top down to a table RAM wrapper is
// here and nowhere else.

`define TB_ECC_EM(S, B, W) u_dut.g_stage[S].u_stage.u_em.g_bank[B].u_bank.g_way[W].u_ram.g_flop.mem
`define TB_ECC_TCM(S) u_dut.g_stage[S].u_stage.u_tcm.u_ram.g_flop.mem
`define TB_ECC_ACT(S) u_dut.g_stage[S].u_stage.u_act.u_ram.g_flop.mem
`define TB_ECC_SAL(S) u_dut.g_stage[S].u_stage.u_sal.u_ram.g_flop.mem
`define TB_ECC_FLOW u_dut.u_fw.u_rec.u_ram.g_flop.mem

function automatic bit ecc_flip_bit(int ram, int way, int word, int index);
  case (ram)
     0: begin
      case (way)
        0: `TB_ECC_EM(0, 0, 0)[word][index] = ~`TB_ECC_EM(0, 0, 0)[word][index];
        1: `TB_ECC_EM(0, 0, 1)[word][index] = ~`TB_ECC_EM(0, 0, 1)[word][index];
        2: `TB_ECC_EM(0, 0, 2)[word][index] = ~`TB_ECC_EM(0, 0, 2)[word][index];
        3: `TB_ECC_EM(0, 0, 3)[word][index] = ~`TB_ECC_EM(0, 0, 3)[word][index];
        4: `TB_ECC_EM(0, 0, 4)[word][index] = ~`TB_ECC_EM(0, 0, 4)[word][index];
        default: return 1'b0;
      endcase
    end
     1: begin
      case (way)
        0: `TB_ECC_EM(0, 1, 0)[word][index] = ~`TB_ECC_EM(0, 1, 0)[word][index];
        1: `TB_ECC_EM(0, 1, 1)[word][index] = ~`TB_ECC_EM(0, 1, 1)[word][index];
        2: `TB_ECC_EM(0, 1, 2)[word][index] = ~`TB_ECC_EM(0, 1, 2)[word][index];
        3: `TB_ECC_EM(0, 1, 3)[word][index] = ~`TB_ECC_EM(0, 1, 3)[word][index];
        4: `TB_ECC_EM(0, 1, 4)[word][index] = ~`TB_ECC_EM(0, 1, 4)[word][index];
        default: return 1'b0;
      endcase
    end
     2: `TB_ECC_TCM(0)[word][index] = ~`TB_ECC_TCM(0)[word][index];
     3: `TB_ECC_ACT(0)[word][index] = ~`TB_ECC_ACT(0)[word][index];
     4: `TB_ECC_SAL(0)[word][index] = ~`TB_ECC_SAL(0)[word][index];
     5: begin
      case (way)
        0: `TB_ECC_EM(1, 0, 0)[word][index] = ~`TB_ECC_EM(1, 0, 0)[word][index];
        1: `TB_ECC_EM(1, 0, 1)[word][index] = ~`TB_ECC_EM(1, 0, 1)[word][index];
        2: `TB_ECC_EM(1, 0, 2)[word][index] = ~`TB_ECC_EM(1, 0, 2)[word][index];
        3: `TB_ECC_EM(1, 0, 3)[word][index] = ~`TB_ECC_EM(1, 0, 3)[word][index];
        4: `TB_ECC_EM(1, 0, 4)[word][index] = ~`TB_ECC_EM(1, 0, 4)[word][index];
        default: return 1'b0;
      endcase
    end
     6: begin
      case (way)
        0: `TB_ECC_EM(1, 1, 0)[word][index] = ~`TB_ECC_EM(1, 1, 0)[word][index];
        1: `TB_ECC_EM(1, 1, 1)[word][index] = ~`TB_ECC_EM(1, 1, 1)[word][index];
        2: `TB_ECC_EM(1, 1, 2)[word][index] = ~`TB_ECC_EM(1, 1, 2)[word][index];
        3: `TB_ECC_EM(1, 1, 3)[word][index] = ~`TB_ECC_EM(1, 1, 3)[word][index];
        4: `TB_ECC_EM(1, 1, 4)[word][index] = ~`TB_ECC_EM(1, 1, 4)[word][index];
        default: return 1'b0;
      endcase
    end
     7: `TB_ECC_TCM(1)[word][index] = ~`TB_ECC_TCM(1)[word][index];
     8: `TB_ECC_ACT(1)[word][index] = ~`TB_ECC_ACT(1)[word][index];
     9: `TB_ECC_SAL(1)[word][index] = ~`TB_ECC_SAL(1)[word][index];
    10: begin
      case (way)
        0: `TB_ECC_EM(2, 0, 0)[word][index] = ~`TB_ECC_EM(2, 0, 0)[word][index];
        1: `TB_ECC_EM(2, 0, 1)[word][index] = ~`TB_ECC_EM(2, 0, 1)[word][index];
        2: `TB_ECC_EM(2, 0, 2)[word][index] = ~`TB_ECC_EM(2, 0, 2)[word][index];
        3: `TB_ECC_EM(2, 0, 3)[word][index] = ~`TB_ECC_EM(2, 0, 3)[word][index];
        4: `TB_ECC_EM(2, 0, 4)[word][index] = ~`TB_ECC_EM(2, 0, 4)[word][index];
        default: return 1'b0;
      endcase
    end
    11: begin
      case (way)
        0: `TB_ECC_EM(2, 1, 0)[word][index] = ~`TB_ECC_EM(2, 1, 0)[word][index];
        1: `TB_ECC_EM(2, 1, 1)[word][index] = ~`TB_ECC_EM(2, 1, 1)[word][index];
        2: `TB_ECC_EM(2, 1, 2)[word][index] = ~`TB_ECC_EM(2, 1, 2)[word][index];
        3: `TB_ECC_EM(2, 1, 3)[word][index] = ~`TB_ECC_EM(2, 1, 3)[word][index];
        4: `TB_ECC_EM(2, 1, 4)[word][index] = ~`TB_ECC_EM(2, 1, 4)[word][index];
        default: return 1'b0;
      endcase
    end
    12: `TB_ECC_TCM(2)[word][index] = ~`TB_ECC_TCM(2)[word][index];
    13: `TB_ECC_ACT(2)[word][index] = ~`TB_ECC_ACT(2)[word][index];
    14: `TB_ECC_SAL(2)[word][index] = ~`TB_ECC_SAL(2)[word][index];
    15: begin
      case (way)
        0: `TB_ECC_EM(3, 0, 0)[word][index] = ~`TB_ECC_EM(3, 0, 0)[word][index];
        1: `TB_ECC_EM(3, 0, 1)[word][index] = ~`TB_ECC_EM(3, 0, 1)[word][index];
        2: `TB_ECC_EM(3, 0, 2)[word][index] = ~`TB_ECC_EM(3, 0, 2)[word][index];
        3: `TB_ECC_EM(3, 0, 3)[word][index] = ~`TB_ECC_EM(3, 0, 3)[word][index];
        4: `TB_ECC_EM(3, 0, 4)[word][index] = ~`TB_ECC_EM(3, 0, 4)[word][index];
        default: return 1'b0;
      endcase
    end
    16: begin
      case (way)
        0: `TB_ECC_EM(3, 1, 0)[word][index] = ~`TB_ECC_EM(3, 1, 0)[word][index];
        1: `TB_ECC_EM(3, 1, 1)[word][index] = ~`TB_ECC_EM(3, 1, 1)[word][index];
        2: `TB_ECC_EM(3, 1, 2)[word][index] = ~`TB_ECC_EM(3, 1, 2)[word][index];
        3: `TB_ECC_EM(3, 1, 3)[word][index] = ~`TB_ECC_EM(3, 1, 3)[word][index];
        4: `TB_ECC_EM(3, 1, 4)[word][index] = ~`TB_ECC_EM(3, 1, 4)[word][index];
        default: return 1'b0;
      endcase
    end
    17: `TB_ECC_TCM(3)[word][index] = ~`TB_ECC_TCM(3)[word][index];
    18: `TB_ECC_ACT(3)[word][index] = ~`TB_ECC_ACT(3)[word][index];
    19: `TB_ECC_SAL(3)[word][index] = ~`TB_ECC_SAL(3)[word][index];
    20: begin
      case (way)
        0: `TB_ECC_EM(4, 0, 0)[word][index] = ~`TB_ECC_EM(4, 0, 0)[word][index];
        1: `TB_ECC_EM(4, 0, 1)[word][index] = ~`TB_ECC_EM(4, 0, 1)[word][index];
        2: `TB_ECC_EM(4, 0, 2)[word][index] = ~`TB_ECC_EM(4, 0, 2)[word][index];
        3: `TB_ECC_EM(4, 0, 3)[word][index] = ~`TB_ECC_EM(4, 0, 3)[word][index];
        4: `TB_ECC_EM(4, 0, 4)[word][index] = ~`TB_ECC_EM(4, 0, 4)[word][index];
        default: return 1'b0;
      endcase
    end
    21: begin
      case (way)
        0: `TB_ECC_EM(4, 1, 0)[word][index] = ~`TB_ECC_EM(4, 1, 0)[word][index];
        1: `TB_ECC_EM(4, 1, 1)[word][index] = ~`TB_ECC_EM(4, 1, 1)[word][index];
        2: `TB_ECC_EM(4, 1, 2)[word][index] = ~`TB_ECC_EM(4, 1, 2)[word][index];
        3: `TB_ECC_EM(4, 1, 3)[word][index] = ~`TB_ECC_EM(4, 1, 3)[word][index];
        4: `TB_ECC_EM(4, 1, 4)[word][index] = ~`TB_ECC_EM(4, 1, 4)[word][index];
        default: return 1'b0;
      endcase
    end
    22: `TB_ECC_TCM(4)[word][index] = ~`TB_ECC_TCM(4)[word][index];
    23: `TB_ECC_ACT(4)[word][index] = ~`TB_ECC_ACT(4)[word][index];
    24: `TB_ECC_SAL(4)[word][index] = ~`TB_ECC_SAL(4)[word][index];
    25: begin
      case (way)
        0: `TB_ECC_EM(5, 0, 0)[word][index] = ~`TB_ECC_EM(5, 0, 0)[word][index];
        1: `TB_ECC_EM(5, 0, 1)[word][index] = ~`TB_ECC_EM(5, 0, 1)[word][index];
        2: `TB_ECC_EM(5, 0, 2)[word][index] = ~`TB_ECC_EM(5, 0, 2)[word][index];
        3: `TB_ECC_EM(5, 0, 3)[word][index] = ~`TB_ECC_EM(5, 0, 3)[word][index];
        4: `TB_ECC_EM(5, 0, 4)[word][index] = ~`TB_ECC_EM(5, 0, 4)[word][index];
        default: return 1'b0;
      endcase
    end
    26: begin
      case (way)
        0: `TB_ECC_EM(5, 1, 0)[word][index] = ~`TB_ECC_EM(5, 1, 0)[word][index];
        1: `TB_ECC_EM(5, 1, 1)[word][index] = ~`TB_ECC_EM(5, 1, 1)[word][index];
        2: `TB_ECC_EM(5, 1, 2)[word][index] = ~`TB_ECC_EM(5, 1, 2)[word][index];
        3: `TB_ECC_EM(5, 1, 3)[word][index] = ~`TB_ECC_EM(5, 1, 3)[word][index];
        4: `TB_ECC_EM(5, 1, 4)[word][index] = ~`TB_ECC_EM(5, 1, 4)[word][index];
        default: return 1'b0;
      endcase
    end
    27: `TB_ECC_TCM(5)[word][index] = ~`TB_ECC_TCM(5)[word][index];
    28: `TB_ECC_ACT(5)[word][index] = ~`TB_ECC_ACT(5)[word][index];
    29: `TB_ECC_SAL(5)[word][index] = ~`TB_ECC_SAL(5)[word][index];
    30: `TB_ECC_FLOW[word][index] = ~`TB_ECC_FLOW[word][index];
    default: return 1'b0;
  endcase
  return 1'b1;
endfunction

`define TB_ECC_PEEK_EM(S, B) \
  case (way) \
    0:       return ECC_WATCH_WIDTH'(`TB_ECC_EM(S, B, 0)[word]); \
    1:       return ECC_WATCH_WIDTH'(`TB_ECC_EM(S, B, 1)[word]); \
    2:       return ECC_WATCH_WIDTH'(`TB_ECC_EM(S, B, 2)[word]); \
    3:       return ECC_WATCH_WIDTH'(`TB_ECC_EM(S, B, 3)[word]); \
    default: return ECC_WATCH_WIDTH'(`TB_ECC_EM(S, B, 4)[word]); \
  endcase

`define TB_ECC_PEEK_STAGE(S) \
  5 * S:     `TB_ECC_PEEK_EM(S, 0) \
  5 * S + 1: `TB_ECC_PEEK_EM(S, 1) \
  5 * S + 2: return ECC_WATCH_WIDTH'(`TB_ECC_TCM(S)[word]); \
  5 * S + 3: return ECC_WATCH_WIDTH'(`TB_ECC_ACT(S)[word]); \
  5 * S + 4: return ECC_WATCH_WIDTH'(`TB_ECC_SAL(S)[word]);

function automatic bit [ECC_WATCH_WIDTH-1:0] ecc_peek(int ram, int way, int word);
  case (ram)
    `TB_ECC_PEEK_STAGE(0)
    `TB_ECC_PEEK_STAGE(1)
    `TB_ECC_PEEK_STAGE(2)
    `TB_ECC_PEEK_STAGE(3)
    `TB_ECC_PEEK_STAGE(4)
    `TB_ECC_PEEK_STAGE(5)
    default: return ECC_WATCH_WIDTH'(`TB_ECC_FLOW[word]);
  endcase
endfunction

`undef TB_ECC_PEEK_STAGE
`undef TB_ECC_PEEK_EM

`undef TB_ECC_EM
`undef TB_ECC_TCM
`undef TB_ECC_ACT
`undef TB_ECC_SAL
`undef TB_ECC_FLOW
