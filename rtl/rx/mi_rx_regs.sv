// =============================================================================
// mi_rx_regs.sv : receive length limit registers
// =============================================================================

module mi_rx_regs
  import mi_pkg::*;
(
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  rb_req_t             i_rb_req,
    output rb_rsp_t             o_rb_rsp,
    output logic    [LEN_W-1:0] o_runt_limit,
    output logic    [LEN_W-1:0] o_giant_limit
);

  localparam logic [RB_ADDR_W-1:0] ADDR_RUNT = RB_RX + RB_ADDR_W'('h0);
  localparam logic [RB_ADDR_W-1:0] ADDR_GIANT = RB_RX + RB_ADDR_W'('h4);
  localparam logic [LEN_W-1:0] RUNT_INIT = LEN_W'(RUNT_RESET);
  localparam logic [LEN_W-1:0] GIANT_INIT = LEN_W'(GIANT_RESET);

  // ===========================================================================
  // Decode
  // ===========================================================================
  logic                hit_runt;
  logic                hit_giant;
  logic    [LEN_W-1:0] runt_r;
  logic    [LEN_W-1:0] giant_r;
  logic                write_runt_r;
  logic                write_giant_r;
  logic    [LEN_W-1:0] write_data_r;
  logic    [LEN_W-1:0] runt_view;
  logic    [LEN_W-1:0] giant_view;
  rb_rsp_t             rsp_nxt;
  rb_rsp_t             rsp_r;

  assign hit_runt   = i_rb_req.valid && (i_rb_req.addr == ADDR_RUNT);
  assign hit_giant  = i_rb_req.valid && (i_rb_req.addr == ADDR_GIANT);

  // A write is applied one cycle after its request, so a read in that cycle
  // is given the written value.
  assign runt_view  = write_runt_r ? write_data_r : runt_r;
  assign giant_view = write_giant_r ? write_data_r : giant_r;

  always_comb begin
    rsp_nxt     = '0;
    rsp_nxt.ack = hit_runt | hit_giant;
    if (!i_rb_req.write) begin
      if (hit_runt) begin
        rsp_nxt.rdata = 32'(runt_view);
      end
      if (hit_giant) begin
        rsp_nxt.rdata = 32'(giant_view);
      end
    end
  end

  // ===========================================================================
  // Registers
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_r         <= '0;
      write_runt_r  <= 1'b0;
      write_giant_r <= 1'b0;
      runt_r        <= RUNT_INIT;
      giant_r       <= GIANT_INIT;
    end else begin
      rsp_r         <= rsp_nxt;
      write_runt_r  <= hit_runt & i_rb_req.write;
      write_giant_r <= hit_giant & i_rb_req.write;
      if (write_runt_r) begin
        runt_r <= write_data_r;
      end
      if (write_giant_r) begin
        giant_r <= write_data_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    write_data_r <= i_rb_req.wdata[LEN_W-1:0];
  end

  assign o_rb_rsp      = rsp_r;
  assign o_runt_limit  = runt_r;
  assign o_giant_limit = giant_r;

  // Upper write data bits have no field
  // verilator lint_off UNUSEDSIGNAL
  logic unused_wdata;
  assign unused_wdata = ^i_rb_req.wdata[31:LEN_W];
  // verilator lint_on UNUSEDSIGNAL

  // ===========================================================================
  // Assertions
  // ===========================================================================
  a_ack_own :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rb_rsp.ack == $past(
      hit_runt | hit_giant
  ))
  else $error("mi_rx_regs: response without a request to RUNT_LIMIT or GIANT_LIMIT");

  a_no_err :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_rb_rsp.err)
  else $error("mi_rx_regs: access refused");

  a_one_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(write_runt_r && write_giant_r))
  else $error("mi_rx_regs: two limit writes in one cycle");

endmodule
