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
  // Collector c at RB_RPT + 0x40 c. Register numbers are {collector, word},
  // so both are fields of the number.
  localparam int OFFSET_W = 6;
  localparam int WORD_W = OFFSET_W - 2;
  localparam int WORDS = 1 << WORD_W;
  localparam int WORD_RATE = 11;
  localparam int WORD_BURST = 12;
  localparam int WORD_SEQ = 13;
  localparam int NUM_REGS = NUM_COLLECTORS * WORDS;
  localparam int INDEX_W = COLL_W + WORD_W;

  function automatic logic [NUM_REGS-1:0][RB_ADDR_W-1:0] reg_addrs();
    logic [NUM_REGS-1:0][RB_ADDR_W-1:0] addrs;
    for (int r = 0; r < NUM_REGS; r++) begin
      addrs[r] = RB_RPT + RB_ADDR_W'(4 * r);
    end
    return addrs;
  endfunction

  // RPT_SEQ is read-only, so a write to it is acknowledged and ignored
  function automatic logic [NUM_REGS-1:0] reg_words(input int last);
    logic [NUM_REGS-1:0] words;
    for (int r = 0; r < NUM_REGS; r++) begin
      words[r] = (r % WORDS) <= last;
    end
    return words;
  endfunction

  // ===========================================================================
  // Register bus
  // ===========================================================================
  logic [INDEX_W-1:0] request_reg;
  logic [INDEX_W-1:0] write_reg;
  logic               write;
  logic [       31:0] write_data;
  logic [       31:0] read_data;
  logic [ COLL_W-1:0] request_collector;
  logic [ WORD_W-1:0] request_word;
  logic [ COLL_W-1:0] write_collector;
  logic [ WORD_W-1:0] write_word;

  mi_rb_slave #(
      .NUM_REGS(NUM_REGS),
      .ADDRS   (reg_addrs()),
      .PRESENT (reg_words(WORD_SEQ)),
      .WRITABLE(reg_words(WORD_BURST))
  ) u_slave (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_rb_req     (i_rb_req),
      .o_rb_rsp     (o_rb_rsp),
      .o_index      (request_reg),
      .o_word       (),
      .i_refuse     (1'b0),
      .i_rdata      (read_data),
      .o_write      (write),
      .o_write_index(write_reg),
      .o_write_word (),
      .o_write_data (write_data)
  );

  assign {request_collector, request_word} = request_reg;
  assign {write_collector, write_word}     = write_reg;

  // ===========================================================================
  // Registers
  // ===========================================================================
  // Reads see the value after a held write
  rpt_template_t [NUM_COLLECTORS-1:0]                  template_r;
  logic          [NUM_COLLECTORS-1:0][     RATE_W-1:0] rate_r;
  logic          [NUM_COLLECTORS-1:0][TOKEN_INT_W-1:0] burst_r;
  rpt_template_t [NUM_COLLECTORS-1:0]                  template_nxt;
  logic          [NUM_COLLECTORS-1:0][     RATE_W-1:0] rate_nxt;
  logic          [NUM_COLLECTORS-1:0][TOKEN_INT_W-1:0] burst_nxt;

  always_comb begin
    template_nxt = template_r;
    rate_nxt     = rate_r;
    burst_nxt    = burst_r;
    if (write) begin
      if (32'(write_word) < RPT_TMPL_WORDS) begin
        template_nxt[write_collector][write_word] = write_data;
      end else if (32'(write_word) == WORD_RATE) begin
        rate_nxt[write_collector] = write_data;
      end else if (32'(write_word) == WORD_BURST) begin
        burst_nxt[write_collector] = write_data[TOKEN_INT_W-1:0];
      end
    end
  end

  always_comb begin
    if (32'(request_word) < RPT_TMPL_WORDS) begin
      read_data = template_nxt[request_collector][request_word];
    end else if (32'(request_word) == WORD_RATE) begin
      read_data = rate_nxt[request_collector];
    end else if (32'(request_word) == WORD_BURST) begin
      read_data = 32'(burst_nxt[request_collector]);
    end else begin
      read_data = i_seq[request_collector];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      template_r <= '0;
      rate_r     <= '0;
      burst_r    <= '0;
    end else begin
      template_r <= template_nxt;
      rate_r     <= rate_nxt;
      burst_r    <= burst_nxt;
    end
  end

  assign o_template = template_r;
  assign o_rate     = rate_r;
  assign o_burst    = burst_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  a_no_err :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_rb_rsp.err)
  else $error("mi_rpt_regs: access refused");

  a_held_without_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !write |=> $stable(
      {template_r, rate_r, burst_r}
  ))
  else $error("mi_rpt_regs: register changed without a write");

endmodule
