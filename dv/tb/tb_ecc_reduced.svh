// ============================================================================
// tb_ecc_reduced.svh : bit flips in the reduced build's table RAMs
// ============================================================================
// Included in tb_top in place of tb_ecc_paths.svh for the reduced RTL, which
// has stage 0 alone. RAMs of the absent stages are refused. The gate-level
// build of make gate-unit-<unit> defines TB_GATE_<unit>, and the RAMs inside
// that unit's netlist are refused as well, because they have no RTL path.

`define TB_ECC_EM(B, W) u_dut.g_stage[0].u_stage.u_em.g_bank[B].u_bank.g_way[W].u_ram.g_flop.mem
`define TB_ECC_TCM u_dut.g_stage[0].u_stage.u_tcm.u_ram.g_flop.mem
`define TB_ECC_ACT u_dut.g_stage[0].u_stage.u_act.u_ram.g_flop.mem
`define TB_ECC_SAL u_dut.g_stage[0].u_stage.u_sal.u_ram.g_flop.mem
`define TB_ECC_FLOW u_dut.u_fw.u_rec.u_ram.g_flop.mem

function automatic bit ecc_flip_bit(int ram, int way, int word, int index);
  case (ram)
`ifndef TB_GATE_MI_STAGE
     0: begin
      case (way)
        0: `TB_ECC_EM(0, 0)[word][index] = ~`TB_ECC_EM(0, 0)[word][index];
        1: `TB_ECC_EM(0, 1)[word][index] = ~`TB_ECC_EM(0, 1)[word][index];
        2: `TB_ECC_EM(0, 2)[word][index] = ~`TB_ECC_EM(0, 2)[word][index];
        3: `TB_ECC_EM(0, 3)[word][index] = ~`TB_ECC_EM(0, 3)[word][index];
        4: `TB_ECC_EM(0, 4)[word][index] = ~`TB_ECC_EM(0, 4)[word][index];
        default: return 1'b0;
      endcase
    end
     1: begin
      case (way)
        0: `TB_ECC_EM(1, 0)[word][index] = ~`TB_ECC_EM(1, 0)[word][index];
        1: `TB_ECC_EM(1, 1)[word][index] = ~`TB_ECC_EM(1, 1)[word][index];
        2: `TB_ECC_EM(1, 2)[word][index] = ~`TB_ECC_EM(1, 2)[word][index];
        3: `TB_ECC_EM(1, 3)[word][index] = ~`TB_ECC_EM(1, 3)[word][index];
        4: `TB_ECC_EM(1, 4)[word][index] = ~`TB_ECC_EM(1, 4)[word][index];
        default: return 1'b0;
      endcase
    end
     2: `TB_ECC_TCM[word][index] = ~`TB_ECC_TCM[word][index];
     3: `TB_ECC_ACT[word][index] = ~`TB_ECC_ACT[word][index];
     4: `TB_ECC_SAL[word][index] = ~`TB_ECC_SAL[word][index];
`endif
`ifndef TB_GATE_MI_FW
    30: `TB_ECC_FLOW[word][index] = ~`TB_ECC_FLOW[word][index];
`endif
    default: return 1'b0;
  endcase
  return 1'b1;
endfunction

// ============================================================================
// Table word watch
// ============================================================================
function automatic bit [ECC_WATCH_WIDTH-1:0] ecc_peek_em(int bank, int way, int word);
`ifdef TB_GATE_MI_STAGE
  tb_error($sformatf("no RAM %0d way %0d in this build", bank, way));
  return '0;
`else
  case ({bank[0], way[2:0]})
    4'h0:    return ECC_WATCH_WIDTH'(`TB_ECC_EM(0, 0)[word]);
    4'h1:    return ECC_WATCH_WIDTH'(`TB_ECC_EM(0, 1)[word]);
    4'h2:    return ECC_WATCH_WIDTH'(`TB_ECC_EM(0, 2)[word]);
    4'h3:    return ECC_WATCH_WIDTH'(`TB_ECC_EM(0, 3)[word]);
    4'h4:    return ECC_WATCH_WIDTH'(`TB_ECC_EM(0, 4)[word]);
    4'h8:    return ECC_WATCH_WIDTH'(`TB_ECC_EM(1, 0)[word]);
    4'h9:    return ECC_WATCH_WIDTH'(`TB_ECC_EM(1, 1)[word]);
    4'hA:    return ECC_WATCH_WIDTH'(`TB_ECC_EM(1, 2)[word]);
    4'hB:    return ECC_WATCH_WIDTH'(`TB_ECC_EM(1, 3)[word]);
    default: return ECC_WATCH_WIDTH'(`TB_ECC_EM(1, 4)[word]);
  endcase
`endif
endfunction

function automatic bit [ECC_WATCH_WIDTH-1:0] ecc_peek(int ram, int way, int word);
  case (ram)
    0, 1:    return ecc_peek_em(ram, way, word);
`ifndef TB_GATE_MI_STAGE
    2:       return ECC_WATCH_WIDTH'(`TB_ECC_TCM[word]);
    3:       return ECC_WATCH_WIDTH'(`TB_ECC_ACT[word]);
    4:       return ECC_WATCH_WIDTH'(`TB_ECC_SAL[word]);
`endif
`ifndef TB_GATE_MI_FW
    30:      return ECC_WATCH_WIDTH'(`TB_ECC_FLOW[word]);
`endif
    default: begin
      tb_error($sformatf("no RAM %0d in this build", ram));
      return '0;
    end
  endcase
endfunction

`undef TB_ECC_EM
`undef TB_ECC_TCM
`undef TB_ECC_ACT
`undef TB_ECC_SAL
`undef TB_ECC_FLOW
