// =============================================================================
// mi_rpt_regs.sv : collector templates, rates and sequence reads
// =============================================================================

module mi_rpt_regs
  import mi_pkg::*;
  import mi_rpt_pkg::*;
(
    input  logic                                                i_clk,
    input  logic                                                i_rst_n,
    input  rb_req_t                                             i_rb_req,
    output rb_rsp_t                                             o_rb_rsp,
    input  logic          [NUM_COLLECTORS-1:0][           31:0] i_seq,
    output rpt_template_t [NUM_COLLECTORS-1:0]                  o_template,
    output logic          [NUM_COLLECTORS-1:0][     RATE_W-1:0] o_rate,
    output logic          [NUM_COLLECTORS-1:0][TOKEN_INT_W-1:0] o_burst
);

  // ===========================================================================
  // Address map
  // ===========================================================================
  // Collector c at RB_RPT + 0x40 c, registers by word offset within it
  localparam int COLLECTOR_W = $clog2(NUM_COLLECTORS);
  localparam int OFFSET_W = 6;
  localparam int WORD_W = OFFSET_W - 2;
  localparam int WORD_RATE = 11;
  localparam int WORD_BURST = 12;
  localparam int WORD_SEQ = 13;
  localparam logic [RB_ADDR_W-1:0] BLOCK_MASK = ~RB_ADDR_W'((NUM_COLLECTORS << OFFSET_W) - 1);

  typedef enum logic [2:0] {
    REG_NONE     = 3'd0,
    REG_TEMPLATE = 3'd1,
    REG_RATE     = 3'd2,
    REG_BURST    = 3'd3,
    REG_SEQ      = 3'd4
  } reg_e;

  // ===========================================================================
  // Decode
  // ===========================================================================
  reg_e                   request_reg;
  logic [COLLECTOR_W-1:0] request_collector;
  logic [     WORD_W-1:0] request_word;

  assign request_collector = i_rb_req.addr[OFFSET_W+:COLLECTOR_W];
  assign request_word = i_rb_req.addr[2+:WORD_W];

  always_comb begin
    request_reg = REG_NONE;
    if (i_rb_req.valid && ((i_rb_req.addr & BLOCK_MASK) == RB_RPT) &&
        (i_rb_req.addr[1:0] == 2'b00)) begin
      if (32'(request_word) < RPT_TMPL_WORDS) begin
        request_reg = REG_TEMPLATE;
      end else if (32'(request_word) == WORD_RATE) begin
        request_reg = REG_RATE;
      end else if (32'(request_word) == WORD_BURST) begin
        request_reg = REG_BURST;
      end else if (32'(request_word) == WORD_SEQ) begin
        request_reg = REG_SEQ;
      end
    end
  end

  // ===========================================================================
  // Registers
  // ===========================================================================
  // A write is held for one cycle and lands at the edge that ends its
  // response cycle. Reads see the value after a pending write.
  rpt_template_t [NUM_COLLECTORS-1:0]                  template_r;
  logic          [NUM_COLLECTORS-1:0][     RATE_W-1:0] rate_r;
  logic          [NUM_COLLECTORS-1:0][TOKEN_INT_W-1:0] burst_r;
  rpt_template_t [NUM_COLLECTORS-1:0]                  template_nxt;
  logic          [NUM_COLLECTORS-1:0][     RATE_W-1:0] rate_nxt;
  logic          [NUM_COLLECTORS-1:0][TOKEN_INT_W-1:0] burst_nxt;
  logic                                                write_pending_r;
  reg_e                                                write_reg_r;
  logic          [   COLLECTOR_W-1:0]                  write_collector_r;
  logic          [        WORD_W-1:0]                  write_word_r;
  logic          [              31:0]                  write_data_r;
  rb_rsp_t                                             rsp_r;
  rb_rsp_t                                             rsp_nxt;

  always_comb begin
    template_nxt = template_r;
    rate_nxt     = rate_r;
    burst_nxt    = burst_r;
    if (write_pending_r) begin
      case (write_reg_r)
        REG_TEMPLATE: template_nxt[write_collector_r][write_word_r] = write_data_r;
        REG_RATE:     rate_nxt[write_collector_r] = write_data_r;
        REG_BURST:    burst_nxt[write_collector_r] = write_data_r[TOKEN_INT_W-1:0];
        default:      template_nxt = template_r;
      endcase
    end
  end

  // RPT_SEQ is read-only, so a write to it is acknowledged and ignored
  always_comb begin
    rsp_nxt = '0;
    if (request_reg != REG_NONE) begin
      rsp_nxt.ack = 1'b1;
    end
    if (!i_rb_req.write) begin
      case (request_reg)
        REG_TEMPLATE: rsp_nxt.rdata = template_nxt[request_collector][request_word];
        REG_RATE:     rsp_nxt.rdata = rate_nxt[request_collector];
        REG_BURST:    rsp_nxt.rdata = 32'(burst_nxt[request_collector]);
        REG_SEQ:      rsp_nxt.rdata = i_seq[request_collector];
        default:      rsp_nxt.rdata = '0;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      template_r        <= '0;
      rate_r            <= '0;
      burst_r           <= '0;
      write_pending_r   <= 1'b0;
      write_reg_r       <= REG_NONE;
      write_collector_r <= '0;
      write_word_r      <= '0;
      write_data_r      <= '0;
      rsp_r             <= '0;
    end else begin
      template_r        <= template_nxt;
      rate_r            <= rate_nxt;
      burst_r           <= burst_nxt;
      write_pending_r   <= (request_reg != REG_NONE) && (request_reg != REG_SEQ) && i_rb_req.write;
      write_reg_r       <= request_reg;
      write_collector_r <= request_collector;
      write_word_r      <= request_word;
      write_data_r      <= i_rb_req.wdata;
      rsp_r             <= rsp_nxt;
    end
  end

  assign o_rb_rsp   = rsp_r;
  assign o_template = template_r;
  assign o_rate     = rate_r;
  assign o_burst    = burst_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  a_ack_own :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (request_reg != REG_NONE) |=> o_rb_rsp.ack)
  else $error("mi_rpt_regs: own address not acknowledged");

  a_quiet_other :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (request_reg == REG_NONE) |=> (o_rb_rsp == '0))
  else $error("mi_rpt_regs: response to an address of another unit");

endmodule
