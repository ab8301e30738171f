// =============================================================================
// mi_rb_slave.sv : register-bus decode, held write and response
// =============================================================================

module mi_rb_slave
  import mi_pkg::*;
#(
    parameter  int                                 NUM_REGS        = 2,
    parameter  logic [NUM_REGS-1:0][RB_ADDR_W-1:0] ADDRS           = '0,
    parameter  int                                 WORDS[NUM_REGS] = '{default: 1},
    parameter  logic [NUM_REGS-1:0]                PRESENT         = '1,
    parameter  logic [NUM_REGS-1:0]                WRITABLE        = '1,
    parameter  int                                 WORD_W          = 1,
    localparam int                                 INDEX_W         = (NUM_REGS > 1) ? $clog2(NUM_REGS) : 1
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  rb_req_t            i_rb_req,
    output rb_rsp_t            o_rb_rsp,
    // Register and word of the request, its refusal, and its value after any
    // held write
    output logic [INDEX_W-1:0] o_index,
    output logic [ WORD_W-1:0] o_word,
    input  logic               i_refuse,
    input  logic [       31:0] i_rdata,
    // Held write, landing at the edge that ends its response cycle
    output logic               o_write,
    output logic [INDEX_W-1:0] o_write_index,
    output logic [ WORD_W-1:0] o_write_word,
    output logic [       31:0] o_write_data
);

  localparam int LANE_W = 2;

  // ===========================================================================
  // Decode
  // ===========================================================================
  // A register of one word matches its address. A range of words matches
  // word addresses from its base, and gives the word within it.
  logic [  INDEX_W-1:0] index;
  logic [   WORD_W-1:0] word;
  logic                 hit;
  logic [RB_ADDR_W-1:0] offset;

  always_comb begin
    hit    = 1'b0;
    index  = '0;
    word   = '0;
    offset = '0;
    for (int r = 0; r < NUM_REGS; r++) begin
      offset = i_rb_req.addr - ADDRS[r];
      if (PRESENT[r] && i_rb_req.valid) begin
        if (WORDS[r] == 1) begin
          if (i_rb_req.addr == ADDRS[r]) begin
            hit   = 1'b1;
            index = INDEX_W'(r);
          end
        end else if ((i_rb_req.addr >= ADDRS[r]) && (offset[LANE_W-1:0] == '0)
            && (32'(offset[RB_ADDR_W-1:LANE_W]) < WORDS[r])) begin
          hit   = 1'b1;
          index = INDEX_W'(r);
          word  = WORD_W'(offset[RB_ADDR_W-1:LANE_W]);
        end
      end
    end
  end

  assign o_index = index;
  assign o_word  = word;

  // ===========================================================================
  // Held write and response
  // ===========================================================================
  // A refused access is answered with err and has no effect. A read behind a
  // write is answered from i_rdata, which the unit forms from its registers
  // after the held write, so it returns the written value.
  logic               write_r;
  logic [INDEX_W-1:0] write_index_r;
  logic [ WORD_W-1:0] write_word_r;
  logic [       31:0] write_data_r;
  rb_rsp_t            rsp_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_r       <= 1'b0;
      write_index_r <= '0;
      write_word_r  <= '0;
      write_data_r  <= '0;
      rsp_r         <= '0;
    end else begin
      write_r       <= hit && i_rb_req.write && WRITABLE[index] && !i_refuse;
      write_index_r <= index;
      write_word_r  <= word;
      write_data_r  <= i_rb_req.wdata;
      rsp_r.ack     <= hit;
      rsp_r.err     <= hit && i_refuse;
      rsp_r.rdata   <= (hit && !i_rb_req.write && !i_refuse) ? i_rdata : '0;
    end
  end

  assign o_rb_rsp      = rsp_r;
  assign o_write       = write_r;
  assign o_write_index = write_index_r;
  assign o_write_word  = write_word_r;
  assign o_write_data  = write_data_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_ack_own :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hit |=> o_rb_rsp.ack)
  else $error("mi_rb_slave: own address not acknowledged");

  a_quiet_other :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !hit |=> o_rb_rsp == '0)
  else $error("mi_rb_slave: response to an address of another unit");

  a_refused_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hit && i_refuse |=> !o_write)
  else $error("mi_rb_slave: refused access held as a write");

  a_write_own :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_write |-> PRESENT[o_write_index] && WRITABLE[o_write_index])
  else $error("mi_rb_slave: held write to a register that takes none");
`endif

endmodule
