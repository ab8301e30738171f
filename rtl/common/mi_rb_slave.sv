// =============================================================================
// mi_rb_slave.sv : register-bus decode, held write and response
// =============================================================================

module mi_rb_slave #(
    parameter  int                              ADDR_W   = 16,
    parameter  int                              NUM_REGS = 2,
    parameter  logic [NUM_REGS-1:0][ADDR_W-1:0] ADDRS    = '0,
    parameter  logic [NUM_REGS-1:0]             PRESENT  = '1,
    parameter  logic [NUM_REGS-1:0]             WRITABLE = '1,
    localparam int                              INDEX_W  = (NUM_REGS > 1) ? $clog2(NUM_REGS) : 1
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    // Register bus
    input  logic               i_req_valid,
    input  logic               i_req_write,
    input  logic [ ADDR_W-1:0] i_req_addr,
    input  logic [       31:0] i_req_wdata,
    output logic               o_rsp_ack,
    output logic               o_rsp_err,
    output logic [       31:0] o_rsp_rdata,
    // Register of the request, and its value after any held write
    output logic [INDEX_W-1:0] o_index,
    input  logic [       31:0] i_rdata,
    // Held write, landing at the edge that ends its response cycle
    output logic               o_write,
    output logic [INDEX_W-1:0] o_write_index,
    output logic [       31:0] o_write_data
);

  // ===========================================================================
  // Decode
  // ===========================================================================
  logic [INDEX_W-1:0] index;
  logic               hit;

  always_comb begin
    hit   = 1'b0;
    index = '0;
    for (int r = 0; r < NUM_REGS; r++) begin
      if (PRESENT[r] && i_req_valid && (i_req_addr == ADDRS[r])) begin
        hit   = 1'b1;
        index = INDEX_W'(r);
      end
    end
  end

  assign o_index = index;

  // ===========================================================================
  // Held write and response
  // ===========================================================================
  // A read behind a write is answered from i_rdata, which the unit forms
  // from its registers after the held write, so it returns the written value.
  logic               write_r;
  logic [INDEX_W-1:0] write_index_r;
  logic [       31:0] write_data_r;
  logic               ack_r;
  logic [       31:0] rdata_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_r       <= 1'b0;
      write_index_r <= '0;
      write_data_r  <= '0;
      ack_r         <= 1'b0;
      rdata_r       <= '0;
    end else begin
      write_r       <= hit && i_req_write && WRITABLE[index];
      write_index_r <= index;
      write_data_r  <= i_req_wdata;
      ack_r         <= hit;
      rdata_r       <= (hit && !i_req_write) ? i_rdata : '0;
    end
  end

  assign o_rsp_ack     = ack_r;
  assign o_rsp_err     = 1'b0;
  assign o_rsp_rdata   = rdata_r;
  assign o_write       = write_r;
  assign o_write_index = write_index_r;
  assign o_write_data  = write_data_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_ack_own :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hit |=> o_rsp_ack)
  else $error("mi_rb_slave: own address not acknowledged");

  a_quiet_other :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !hit |=> !o_rsp_ack && o_rsp_rdata == '0)
  else $error("mi_rb_slave: response to an address of another unit");

  a_write_own :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_write |-> PRESENT[o_write_index] && WRITABLE[o_write_index])
  else $error("mi_rb_slave: held write to a register that takes none");
`endif

endmodule
