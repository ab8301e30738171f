// =============================================================================
// mi_tmd_regs.sv : telemetry configuration registers
// =============================================================================

module mi_tmd_regs
  import mi_pkg::*;
#(
    localparam int                    INTERVAL_W          = 24,
    parameter  logic [INTERVAL_W-1:0] UTIL_INTERVAL_RESET = 24'h01_0000,
    localparam int                    K_W                 = 4,
    localparam int                    USER_W              = CONT_IDX_W,
    localparam int                    BITMAP_W            = 16
) (
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    input  rb_req_t                             i_rb_req,
    output rb_rsp_t                             o_rb_rsp,
    output logic    [          31:0]            o_node_id,
    output logic    [       K_W-1:0]            o_qavg_k,
    output logic    [       K_W-1:0]            o_util_k,
    output logic    [INTERVAL_W-1:0]            o_util_interval,
    output logic    [    USER_W-1:0]            o_user_cont,
    output logic    [  BITMAP_W-1:0]            o_report_bitmap,
    output logic    [NUM_LPORTS-1:0][LEN_W-1:0] o_mtu
);

  // ===========================================================================
  // Address map
  // ===========================================================================
  localparam logic [RB_ADDR_W-1:0] ADDR_NODE_ID = RB_TMD + 16'h0000;
  localparam logic [RB_ADDR_W-1:0] ADDR_QAVG_K = RB_TMD + 16'h0004;
  localparam logic [RB_ADDR_W-1:0] ADDR_UTIL_K = RB_TMD + 16'h0008;
  localparam logic [RB_ADDR_W-1:0] ADDR_UTIL_INTERVAL = RB_TMD + 16'h000C;
  localparam logic [RB_ADDR_W-1:0] ADDR_USER_CONT = RB_TMD + 16'h0010;
  localparam logic [RB_ADDR_W-1:0] ADDR_REPORT_BITMAP = RB_TMD + 16'h0014;
  localparam logic [RB_ADDR_W-1:0] ADDR_MTU_BASE = RB_TMD + 16'h0020;
  localparam int MTU_STRIDE = 4;

  localparam logic [USER_W-1:0] USER_CONT_RESET = 6'h3F;
  localparam logic [LEN_W-1:0] MTU_RESET_VALUE = LEN_W'(MTU_RESET);

  typedef enum logic [3:0] {
    REG_NONE          = 4'd0,
    REG_NODE_ID       = 4'd1,
    REG_QAVG_K        = 4'd2,
    REG_UTIL_K        = 4'd3,
    REG_UTIL_INTERVAL = 4'd4,
    REG_USER_CONT     = 4'd5,
    REG_REPORT_BITMAP = 4'd6,
    REG_MTU           = 4'd7
  } reg_e;

  typedef struct packed {
    logic [31:0]                      node_id;
    logic [K_W-1:0]                   qavg_k;
    logic [K_W-1:0]                   util_k;
    logic [INTERVAL_W-1:0]            util_interval;
    logic [USER_W-1:0]                user_cont;
    logic [BITMAP_W-1:0]              report_bitmap;
    logic [NUM_LPORTS-1:0][LEN_W-1:0] mtu;
  } regs_t;

  // ===========================================================================
  // Decode
  // ===========================================================================
  reg_e               request_reg;
  logic [LPORT_W-1:0] request_port;

  always_comb begin
    request_reg  = REG_NONE;
    request_port = '0;
    if (i_rb_req.valid) begin
      case (i_rb_req.addr)
        ADDR_NODE_ID:       request_reg = REG_NODE_ID;
        ADDR_QAVG_K:        request_reg = REG_QAVG_K;
        ADDR_UTIL_K:        request_reg = REG_UTIL_K;
        ADDR_UTIL_INTERVAL: request_reg = REG_UTIL_INTERVAL;
        ADDR_USER_CONT:     request_reg = REG_USER_CONT;
        ADDR_REPORT_BITMAP: request_reg = REG_REPORT_BITMAP;
        default: begin
          for (int p = 0; p < NUM_LPORTS; p++) begin
            if (i_rb_req.addr == ADDR_MTU_BASE + RB_ADDR_W'(MTU_STRIDE * p)) begin
              request_reg  = REG_MTU;
              request_port = LPORT_W'(p);
            end
          end
        end
      endcase
    end
  end

  // ===========================================================================
  // Registers
  // ===========================================================================
  // A write is held for one cycle and lands at the edge that ends its
  // response cycle. Reads see regs_nxt, so a read right behind a write
  // returns the written value.
  regs_t                 regs_r;
  regs_t                 regs_nxt;
  logic                  write_pending_r;
  reg_e                  write_reg_r;
  logic    [LPORT_W-1:0] write_port_r;
  logic    [       31:0] write_data_r;
  rb_rsp_t               rsp_r;
  rb_rsp_t               rsp_nxt;

  always_comb begin
    regs_nxt = regs_r;
    if (write_pending_r) begin
      case (write_reg_r)
        REG_NODE_ID:       regs_nxt.node_id = write_data_r;
        REG_QAVG_K:        regs_nxt.qavg_k = write_data_r[K_W-1:0];
        REG_UTIL_K:        regs_nxt.util_k = write_data_r[K_W-1:0];
        REG_UTIL_INTERVAL: regs_nxt.util_interval = write_data_r[INTERVAL_W-1:0];
        REG_USER_CONT:     regs_nxt.user_cont = write_data_r[USER_W-1:0];
        REG_REPORT_BITMAP: regs_nxt.report_bitmap = write_data_r[BITMAP_W-1:0];
        REG_MTU:           regs_nxt.mtu[write_port_r] = write_data_r[LEN_W-1:0];
        default:           regs_nxt = regs_r;
      endcase
    end
  end

  // Read response
  always_comb begin
    rsp_nxt = '0;
    if (request_reg != REG_NONE) begin
      rsp_nxt.ack = 1'b1;
    end
    if (!i_rb_req.write) begin
      case (request_reg)
        REG_NODE_ID:       rsp_nxt.rdata = regs_nxt.node_id;
        REG_QAVG_K:        rsp_nxt.rdata = 32'(regs_nxt.qavg_k);
        REG_UTIL_K:        rsp_nxt.rdata = 32'(regs_nxt.util_k);
        REG_UTIL_INTERVAL: rsp_nxt.rdata = 32'(regs_nxt.util_interval);
        REG_USER_CONT:     rsp_nxt.rdata = 32'(regs_nxt.user_cont);
        REG_REPORT_BITMAP: rsp_nxt.rdata = 32'(regs_nxt.report_bitmap);
        REG_MTU:           rsp_nxt.rdata = 32'(regs_nxt.mtu[request_port]);
        default:           rsp_nxt.rdata = '0;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      regs_r.node_id       <= '0;
      regs_r.qavg_k        <= '0;
      regs_r.util_k        <= '0;
      regs_r.util_interval <= UTIL_INTERVAL_RESET;
      regs_r.user_cont     <= USER_CONT_RESET;
      regs_r.report_bitmap <= '0;
      regs_r.mtu           <= {NUM_LPORTS{MTU_RESET_VALUE}};
      write_pending_r      <= 1'b0;
      write_reg_r          <= REG_NONE;
      write_port_r         <= '0;
      write_data_r         <= '0;
      rsp_r                <= '0;
    end else begin
      regs_r          <= regs_nxt;
      write_pending_r <= (request_reg != REG_NONE) && i_rb_req.write;
      write_reg_r     <= request_reg;
      write_port_r    <= request_port;
      write_data_r    <= i_rb_req.wdata;
      rsp_r           <= rsp_nxt;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  assign o_rb_rsp        = rsp_r;
  assign o_node_id       = regs_r.node_id;
  assign o_qavg_k        = regs_r.qavg_k;
  assign o_util_k        = regs_r.util_k;
  assign o_util_interval = regs_r.util_interval;
  assign o_user_cont     = regs_r.user_cont;
  assign o_report_bitmap = regs_r.report_bitmap;
  assign o_mtu           = regs_r.mtu;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  // Answer exactly the cycle after a request to an own address
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (request_reg != REG_NONE) |=> o_rb_rsp.ack)
  else $error("own address not acknowledged");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (request_reg == REG_NONE) |=> !o_rb_rsp.ack && o_rb_rsp.rdata == '0)
  else $error("response to an address of another unit");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_rb_rsp.err)
  else $error("telemetry registers never refuse an access");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   write_pending_r |-> write_reg_r != REG_NONE)
  else $error("pending write without a register");

endmodule
