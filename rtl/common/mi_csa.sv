// =============================================================================
// mi_csa.sv : carry-save adder tree modulo 0xFFFF
// =============================================================================

module mi_csa #(
    parameter  int TERMS  = 3,
    localparam int HALF_W = 16
) (
    input  logic [ TERMS-1:0][HALF_W-1:0] i_terms,
    output logic [HALF_W-1:0]             o_sum,
    output logic [HALF_W-1:0]             o_carry
);

  localparam int MAX_LEVELS = 16;

  // The carry out of bit 15 weighs 2^16, which is 1 modulo 0xFFFF, so it
  // wraps into bit 0 instead of growing the word.
  function automatic logic [1:0][HALF_W-1:0] reduce(input logic [TERMS-1:0][HALF_W-1:0] addends);
    logic [TERMS-1:0][HALF_W-1:0] level;
    int count;
    int next;
    level = addends;
    count = TERMS;
    for (int step = 0; step < MAX_LEVELS; step++) begin
      if (count > 2) begin
        next = 0;
        for (int group = 0; group < count / 3; group++) begin
          logic [HALF_W-1:0] a;
          logic [HALF_W-1:0] b;
          logic [HALF_W-1:0] c;
          logic [HALF_W-1:0] majority;
          a             = level[3*group];
          b             = level[3*group+1];
          c             = level[3*group+2];
          majority      = (a & b) | (a & c) | (b & c);
          level[next]   = a ^ b ^ c;
          level[next+1] = {majority[HALF_W-2:0], majority[HALF_W-1]};
          next          = next + 2;
        end
        for (int rest = 3 * (count / 3); rest < count; rest++) begin
          level[next] = level[rest];
          next        = next + 1;
        end
        count = next;
      end
    end
    if (count == 1) begin
      level[1] = '0;
    end
    return {level[1], level[0]};
  endfunction

  logic [1:0][HALF_W-1:0] reduced;

  assign reduced = reduce(i_terms);
  assign o_sum   = reduced[0];
  assign o_carry = reduced[1];

  if (TERMS < 1 || TERMS > 1024) begin : g_terms_check
    $error("mi_csa: TERMS out of range");
  end

endmodule
