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

  localparam int NUM_REGS = 2;
  localparam int REG_RUNT = 0;
  localparam int REG_GIANT = 1;
  localparam logic [NUM_REGS-1:0][RB_ADDR_W-1:0] ADDRS = {
    RB_RX + RB_ADDR_W'('h4), RB_RX + RB_ADDR_W'('h0)
  };
  localparam logic [LEN_W-1:0] RUNT_INIT = LEN_W'(RUNT_RESET);
  localparam logic [LEN_W-1:0] GIANT_INIT = LEN_W'(GIANT_RESET);

  // ===========================================================================
  // Register bus
  // ===========================================================================
  logic             request_reg;
  logic             write;
  logic             write_reg;
  logic [     31:0] write_data;
  logic [     31:0] read_data;
  logic [LEN_W-1:0] runt_r;
  logic [LEN_W-1:0] giant_r;
  logic [LEN_W-1:0] runt_nxt;
  logic [LEN_W-1:0] giant_nxt;

  mi_rb_slave #(
      .NUM_REGS(NUM_REGS),
      .ADDRS   (ADDRS)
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

  // ===========================================================================
  // Registers
  // ===========================================================================
  always_comb begin
    runt_nxt  = runt_r;
    giant_nxt = giant_r;
    if (write && (32'(write_reg) == REG_RUNT)) begin
      runt_nxt = write_data[LEN_W-1:0];
    end
    if (write && (32'(write_reg) == REG_GIANT)) begin
      giant_nxt = write_data[LEN_W-1:0];
    end
    read_data = (32'(request_reg) == REG_GIANT) ? 32'(giant_nxt) : 32'(runt_nxt);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      runt_r  <= RUNT_INIT;
      giant_r <= GIANT_INIT;
    end else begin
      runt_r  <= runt_nxt;
      giant_r <= giant_nxt;
    end
  end

  assign o_runt_limit  = runt_r;
  assign o_giant_limit = giant_r;

  // Upper write data bits have no field
  // verilator lint_off UNUSEDSIGNAL
  logic unused_wdata;
  assign unused_wdata = ^write_data[31:LEN_W];
  // verilator lint_on UNUSEDSIGNAL

  // ===========================================================================
  // Assertions
  // ===========================================================================
  a_no_err :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_rb_rsp.err)
  else $error("mi_rx_regs: access refused");

  a_limits_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !write |=> $stable({runt_r, giant_r}))
  else $error("mi_rx_regs: limit changed without a write");

endmodule
