// =============================================================================
// mi_tmd_regs.sv : telemetry configuration registers
// =============================================================================

module mi_tmd_regs
  import mi_pkg::*;
  import mi_tmd_pkg::*;
(
    input  logic      i_clk,
    input  logic      i_rst_n,
    input  rb_req_t   i_rb_req,
    output rb_rsp_t   o_rb_rsp,
    output tmd_regs_t o_regs
);

  // ===========================================================================
  // Address map
  // ===========================================================================
  localparam logic [RB_ADDR_W-1:0] ADDR_MTU_BASE = RB_TMD + RB_ADDR_W'(MTU_ADDR_OFF);

  if (NUM_SINGLE > MTU_FIRST || NUM_LPORTS > MTU_FIRST) begin : g_map_check
    $error("mi_tmd_regs: the MTU registers overlap the others");
  end

  function automatic logic [NUM_REGS-1:0][RB_ADDR_W-1:0] reg_addrs();
    logic [NUM_REGS-1:0][RB_ADDR_W-1:0] addrs;
    addrs = '0;
    for (int r = 0; r < NUM_SINGLE; r++) begin
      addrs[r] = RB_TMD + RB_ADDR_W'(REG_STRIDE * r);
    end
    for (int p = 0; p < NUM_LPORTS; p++) begin
      addrs[MTU_FIRST+p] = ADDR_MTU_BASE + RB_ADDR_W'(REG_STRIDE * p);
    end
    return addrs;
  endfunction

  function automatic logic [NUM_REGS-1:0] reg_present();
    logic [NUM_REGS-1:0] present;
    present = '0;
    for (int r = 0; r < NUM_SINGLE; r++) begin
      present[r] = 1'b1;
    end
    for (int p = 0; p < NUM_LPORTS; p++) begin
      present[MTU_FIRST+p] = 1'b1;
    end
    return present;
  endfunction

  // ===========================================================================
  // Register bus
  // ===========================================================================
  logic [REG_INDEX_W-1:0] request_reg;
  logic [REG_INDEX_W-1:0] write_reg;
  logic                   write;
  logic [     WORD_W-1:0] write_data;
  logic [     WORD_W-1:0] read_data;

  mi_rb_slave #(
      .NUM_REGS(NUM_REGS),
      .ADDRS   (reg_addrs()),
      .PRESENT (reg_present())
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
  // Reads see regs_nxt, so a read right behind a write returns the written
  // value.
  tmd_regs_t regs_r;
  tmd_regs_t regs_nxt;

  always_comb begin
    regs_nxt = regs_r;
    if (write) begin
      if (write_reg[LPORT_W]) begin
        regs_nxt.mtu[write_reg[LPORT_W-1:0]] = write_data[LEN_W-1:0];
      end else begin
        case (write_reg)
          REG_NODE_ID:       regs_nxt.node_id = write_data;
          REG_QAVG_K:        regs_nxt.qavg_k = write_data[K_W-1:0];
          REG_UTIL_K:        regs_nxt.util_k = write_data[K_W-1:0];
          REG_UTIL_INTERVAL: regs_nxt.util_interval = write_data[INTERVAL_W-1:0];
          REG_USER_CONT:     regs_nxt.user_cont = write_data[USER_W-1:0];
          REG_REPORT_BITMAP: regs_nxt.report_bitmap = write_data[BITMAP_W-1:0];
          REG_SINK_PORTS:    regs_nxt.sink_ports = write_data[NUM_LPORTS-1:0];
          default:           regs_nxt = regs_r;
        endcase
      end
    end
  end

  // Read value
  always_comb begin
    read_data = '0;
    if (request_reg[LPORT_W]) begin
      read_data = WORD_W'(regs_nxt.mtu[request_reg[LPORT_W-1:0]]);
    end else begin
      case (request_reg)
        REG_NODE_ID:       read_data = regs_nxt.node_id;
        REG_QAVG_K:        read_data = WORD_W'(regs_nxt.qavg_k);
        REG_UTIL_K:        read_data = WORD_W'(regs_nxt.util_k);
        REG_UTIL_INTERVAL: read_data = WORD_W'(regs_nxt.util_interval);
        REG_USER_CONT:     read_data = WORD_W'(regs_nxt.user_cont);
        REG_REPORT_BITMAP: read_data = WORD_W'(regs_nxt.report_bitmap);
        REG_SINK_PORTS:    read_data = WORD_W'(regs_nxt.sink_ports);
        default:           read_data = '0;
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
      regs_r.sink_ports    <= '0;
      regs_r.mtu           <= {NUM_LPORTS{MTU_RESET_VALUE}};
    end else begin
      regs_r <= regs_nxt;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  assign o_regs = regs_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  a_no_err :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_rb_rsp.err)
  else $error("mi_tmd_regs: telemetry registers never refuse an access");

  a_held_without_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !write |=> $stable(regs_r))
  else $error("mi_tmd_regs: register changed without a write");

endmodule
