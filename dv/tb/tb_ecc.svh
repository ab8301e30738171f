// ============================================================================
// tb_ecc.svh : table RAM code words and bit-flip requests
// ============================================================================

// ============================================================================
// Code words
// ============================================================================
// Data bits of each table RAM word, in the low bits of the code word
localparam int ECC_EM_DATA = 262;
localparam int ECC_TCM_DATA = 133;
localparam int ECC_ACT_DATA = 516;
localparam int ECC_SAL_DATA = 64;
localparam int ECC_FLOW_DATA = 64;
localparam int ECC_FLOW_PER_WORD = 4;

localparam int ECC_RAM_FLOW = 30;
localparam int ECC_RAMS = 31;

typedef enum int {
  ECC_KIND_EM   = 0,
  ECC_KIND_TCM  = 1,
  ECC_KIND_ACT  = 2,
  ECC_KIND_SAL  = 3,
  ECC_KIND_FLOW = 4
} ecc_kind_e;

function automatic ecc_kind_e ecc_kind_of(int ram);
  if (ram == ECC_RAM_FLOW) return ECC_KIND_FLOW;
  case (ram % 5)
    0, 1:    return ECC_KIND_EM;
    2:       return ECC_KIND_TCM;
    3:       return ECC_KIND_ACT;
    default: return ECC_KIND_SAL;
  endcase
endfunction

function automatic int ecc_data_width(int ram);
  case (ecc_kind_of(ram))
    ECC_KIND_EM:  return ECC_EM_DATA;
    ECC_KIND_TCM: return ECC_TCM_DATA;
    ECC_KIND_ACT: return ECC_ACT_DATA;
    ECC_KIND_SAL: return ECC_SAL_DATA;
    default:      return ECC_FLOW_DATA;
  endcase
endfunction

function automatic int ecc_code_width(int ram);
  int data_w = ecc_data_width(ram);
  return data_w + mi_secded_ref_pkg::hamming_bits(data_w) + 1;
endfunction

// Syndrome of a flip of bit_a, and of bit_b unless it is negative, as the
// ECC log keeps it in 10 bits
function automatic int unsigned ecc_syndrome(int ram, int bit_a, int bit_b);
  mi_secded_ref_pkg::word_t mask = '0;
  mask[bit_a] = 1'b1;
  if (bit_b >= 0) mask[bit_b] = 1'b1;
  return mi_secded_ref_pkg::flip_syndrome(ecc_data_width(ram), mask) & 32'h3FF;
endfunction

// ============================================================================
// Flip requests
// ============================================================================
// ram as numbered by the ECC log, word the RAM address and way the exact-match
// way RAM. Bits count from bit 0 of the word, so a flow record k adds
// k x its code width.
typedef struct {
  int ram;
  int way;
  int word;
  int bit_a;
  int bit_b;
} ecc_flip_t;

ecc_flip_t ecc_flips[$];
int unsigned ecc_flips_done;

// ============================================================================
// RAM word watch
// ============================================================================
// One table RAM word, named as a flip names it, sampled after every clock
// edge ahead of the flips. The change cycle is the cycle, as the test counts
// it at its tick, of the first edge after the arming that changed the word.
localparam int ECC_WATCH_WIDTH = 1024;

bit                         ecc_watch_on;
bit                         ecc_watch_primed;
int                         ecc_watch_ram;
int                         ecc_watch_way;
int                         ecc_watch_word;
bit [ECC_WATCH_WIDTH-1:0]   ecc_watch_value;
longint                     ecc_watch_change;

function automatic void ecc_watch_arm(int ram, int way, int word);
  ecc_watch_ram    = ram;
  ecc_watch_way    = way;
  ecc_watch_word   = word;
  ecc_watch_primed = 1'b0;
  ecc_watch_change = -1;
  ecc_watch_on     = 1'b1;
endfunction
