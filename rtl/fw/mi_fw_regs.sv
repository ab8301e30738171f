// =============================================================================
// mi_fw_regs.sv : flow watch configuration registers
// =============================================================================

module mi_fw_regs
  import mi_pkg::*;
  import mi_fw_pkg::*;
#(
    localparam int LAT_SHIFT_W   = 6,
    localparam int DEPTH_SHIFT_W = 5,
    localparam int TIME_SHIFT_W  = 5
) (
    input  logic                                        i_clk,
    input  logic                                        i_rst_n,
    input  rb_req_t                                     i_rb_req,
    output rb_rsp_t                                     o_rb_rsp,
    // Hash words right-aligned in the CRC input, in register order
    output logic    [ FW_HASH_CONT-1:0]                 o_hash_valid,
    output logic    [ FW_HASH_CONT-1:0][CONT_IDX_W-1:0] o_hash_cont,
    output logic    [  LAT_SHIFT_W-1:0]                 o_lat_shift,
    output logic    [DEPTH_SHIFT_W-1:0]                 o_depth_shift,
    output logic    [  FW_BUCKET_W-1:0]                 o_lat_delta,
    output logic    [  FW_BUCKET_W-1:0]                 o_depth_delta,
    output logic    [   FW_STAMP_W-1:0]                 o_refresh,
    output logic    [ TIME_SHIFT_W-1:0]                 o_time_shift
);

  // ===========================================================================
  // Address map
  // ===========================================================================
  localparam logic [RB_ADDR_W-1:0] ADDR_HASH_SEL = RB_FW + 16'h0000;
  localparam logic [RB_ADDR_W-1:0] ADDR_LAT_SHIFT = RB_FW + 16'h0030;
  localparam logic [RB_ADDR_W-1:0] ADDR_DEPTH_SHIFT = RB_FW + 16'h0034;
  localparam logic [RB_ADDR_W-1:0] ADDR_LAT_DELTA = RB_FW + 16'h0038;
  localparam logic [RB_ADDR_W-1:0] ADDR_DEPTH_DELTA = RB_FW + 16'h003C;
  localparam logic [RB_ADDR_W-1:0] ADDR_REFRESH = RB_FW + 16'h0040;
  localparam logic [RB_ADDR_W-1:0] ADDR_TIME_SHIFT = RB_FW + 16'h0044;
  localparam int SEL_STRIDE = 4;
  localparam int SEL_VALID_BIT = 31;
  localparam int SEL_INDEX_W = $clog2(FW_HASH_CONT);
  localparam int COUNT_W = $clog2(FW_HASH_CONT + 1);

  typedef enum logic [2:0] {
    REG_NONE        = 3'd0,
    REG_HASH_SEL    = 3'd1,
    REG_LAT_SHIFT   = 3'd2,
    REG_DEPTH_SHIFT = 3'd3,
    REG_LAT_DELTA   = 3'd4,
    REG_DEPTH_DELTA = 3'd5,
    REG_REFRESH     = 3'd6,
    REG_TIME_SHIFT  = 3'd7
  } reg_e;

  typedef struct packed {
    logic [FW_HASH_CONT-1:0]                 sel_valid;
    logic [FW_HASH_CONT-1:0][CONT_IDX_W-1:0] sel_cont;
    logic [LAT_SHIFT_W-1:0]                  lat_shift;
    logic [DEPTH_SHIFT_W-1:0]                depth_shift;
    logic [FW_BUCKET_W-1:0]                  lat_delta;
    logic [FW_BUCKET_W-1:0]                  depth_delta;
    logic [FW_STAMP_W-1:0]                   refresh;
    logic [TIME_SHIFT_W-1:0]                 time_shift;
  } regs_t;

  // ===========================================================================
  // Decode
  // ===========================================================================
  reg_e                   request_reg;
  logic [SEL_INDEX_W-1:0] request_sel;

  always_comb begin
    request_reg = REG_NONE;
    request_sel = '0;
    if (i_rb_req.valid) begin
      case (i_rb_req.addr)
        ADDR_LAT_SHIFT:   request_reg = REG_LAT_SHIFT;
        ADDR_DEPTH_SHIFT: request_reg = REG_DEPTH_SHIFT;
        ADDR_LAT_DELTA:   request_reg = REG_LAT_DELTA;
        ADDR_DEPTH_DELTA: request_reg = REG_DEPTH_DELTA;
        ADDR_REFRESH:     request_reg = REG_REFRESH;
        ADDR_TIME_SHIFT:  request_reg = REG_TIME_SHIFT;
        default: begin
          for (int i = 0; i < FW_HASH_CONT; i++) begin
            if (i_rb_req.addr == ADDR_HASH_SEL + RB_ADDR_W'(SEL_STRIDE * i)) begin
              request_reg = REG_HASH_SEL;
              request_sel = SEL_INDEX_W'(i);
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
  // response cycle, together with the aligned hash selection.
  regs_t                                      regs_r;
  regs_t                                      regs_nxt;
  logic                                       write_pending_r;
  reg_e                                       write_reg_r;
  logic    [ SEL_INDEX_W-1:0]                 write_sel_r;
  logic    [            31:0]                 write_data_r;
  rb_rsp_t                                    rsp_r;
  rb_rsp_t                                    rsp_nxt;
  logic    [FW_HASH_CONT-1:0]                 hash_valid_r;
  logic    [FW_HASH_CONT-1:0][CONT_IDX_W-1:0] hash_cont_r;
  logic    [FW_HASH_CONT-1:0]                 hash_valid_nxt;
  logic    [FW_HASH_CONT-1:0][CONT_IDX_W-1:0] hash_cont_nxt;

  always_comb begin
    regs_nxt = regs_r;
    if (write_pending_r) begin
      case (write_reg_r)
        REG_HASH_SEL: begin
          regs_nxt.sel_valid[write_sel_r] = write_data_r[SEL_VALID_BIT];
          regs_nxt.sel_cont[write_sel_r]  = write_data_r[CONT_IDX_W-1:0];
        end
        REG_LAT_SHIFT:   regs_nxt.lat_shift = write_data_r[LAT_SHIFT_W-1:0];
        REG_DEPTH_SHIFT: regs_nxt.depth_shift = write_data_r[DEPTH_SHIFT_W-1:0];
        REG_LAT_DELTA:   regs_nxt.lat_delta = write_data_r[FW_BUCKET_W-1:0];
        REG_DEPTH_DELTA: regs_nxt.depth_delta = write_data_r[FW_BUCKET_W-1:0];
        REG_REFRESH:     regs_nxt.refresh = write_data_r[FW_STAMP_W-1:0];
        REG_TIME_SHIFT:  regs_nxt.time_shift = write_data_r[TIME_SHIFT_W-1:0];
        default:         regs_nxt = regs_r;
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
        REG_HASH_SEL: begin
          rsp_nxt.rdata[SEL_VALID_BIT]  = regs_nxt.sel_valid[request_sel];
          rsp_nxt.rdata[CONT_IDX_W-1:0] = regs_nxt.sel_cont[request_sel];
        end
        REG_LAT_SHIFT:   rsp_nxt.rdata = 32'(regs_nxt.lat_shift);
        REG_DEPTH_SHIFT: rsp_nxt.rdata = 32'(regs_nxt.depth_shift);
        REG_LAT_DELTA:   rsp_nxt.rdata = 32'(regs_nxt.lat_delta);
        REG_DEPTH_DELTA: rsp_nxt.rdata = 32'(regs_nxt.depth_delta);
        REG_REFRESH:     rsp_nxt.rdata = 32'(regs_nxt.refresh);
        REG_TIME_SHIFT:  rsp_nxt.rdata = 32'(regs_nxt.time_shift);
        default:         rsp_nxt.rdata = '0;
      endcase
    end
  end

  // ===========================================================================
  // Hash word alignment
  // ===========================================================================
  // Valid selections move to the end of the CRC input in register order. The
  // CRC starts at zero, so the zero words ahead of them change nothing, and
  // the hash datapath always runs over all twelve words.
  always_comb begin
    logic [COUNT_W-1:0] after;
    logic [COUNT_W-1:0] position;
    hash_valid_nxt = '0;
    hash_cont_nxt  = '0;
    after          = '0;
    position       = '0;
    for (int i = FW_HASH_CONT - 1; i >= 0; i--) begin
      if (regs_nxt.sel_valid[i]) begin
        after = after + 1'b1;
        position = COUNT_W'(FW_HASH_CONT) - after;
        hash_valid_nxt[position[SEL_INDEX_W-1:0]] = 1'b1;
        hash_cont_nxt[position[SEL_INDEX_W-1:0]] = regs_nxt.sel_cont[i];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      regs_r          <= '0;
      hash_valid_r    <= '0;
      hash_cont_r     <= '0;
      write_pending_r <= 1'b0;
      write_reg_r     <= REG_NONE;
      write_sel_r     <= '0;
      write_data_r    <= '0;
      rsp_r           <= '0;
    end else begin
      regs_r          <= regs_nxt;
      hash_valid_r    <= hash_valid_nxt;
      hash_cont_r     <= hash_cont_nxt;
      write_pending_r <= (request_reg != REG_NONE) && i_rb_req.write;
      write_reg_r     <= request_reg;
      write_sel_r     <= request_sel;
      write_data_r    <= i_rb_req.wdata;
      rsp_r           <= rsp_nxt;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  assign o_rb_rsp      = rsp_r;
  assign o_hash_valid  = hash_valid_r;
  assign o_hash_cont   = hash_cont_r;
  assign o_lat_shift   = regs_r.lat_shift;
  assign o_depth_shift = regs_r.depth_shift;
  assign o_lat_delta   = regs_r.lat_delta;
  assign o_depth_delta = regs_r.depth_delta;
  assign o_refresh     = regs_r.refresh;
  assign o_time_shift  = regs_r.time_shift;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  a_ack_own :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (request_reg != REG_NONE) |=> o_rb_rsp.ack)
  else $error("mi_fw_regs: own address not acknowledged");

  a_quiet_other :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (request_reg == REG_NONE) |=> (o_rb_rsp == '0))
  else $error("mi_fw_regs: response to an address of another unit");

  a_hash_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(
      hash_valid_r
  ) == $countones(
      regs_r.sel_valid
  ))
  else $error("mi_fw_regs: aligned hash selection lost a word");

endmodule
