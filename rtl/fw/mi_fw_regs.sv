// =============================================================================
// mi_fw_regs.sv : flow watch configuration registers
// =============================================================================

module mi_fw_regs
  import mi_pkg::*;
  import mi_fw_pkg::*;
(
    input  logic                                          i_clk,
    input  logic                                          i_rst_n,
    input  rb_req_t                                       i_rb_req,
    output rb_rsp_t                                       o_rb_rsp,
    // Hash words right-aligned in the CRC input, in register order
    output logic       [FW_HASH_CONT-1:0]                 o_hash_valid,
    output logic       [FW_HASH_CONT-1:0][CONT_IDX_W-1:0] o_hash_cont,
    output fw_config_t                                    o_config
);

  // ===========================================================================
  // Address map
  // ===========================================================================
  // Hash selections are registers 0 to FW_HASH_CONT - 1, then the rest, one
  // word apart from RB_FW
  localparam int NUM_REGS = FW_HASH_CONT + 6;
  localparam int INDEX_W = $clog2(NUM_REGS);
  localparam int REG_STRIDE = 4;
  localparam int SEL_INDEX_W = $clog2(FW_HASH_CONT);
  localparam int COUNT_W = $clog2(FW_HASH_CONT + 1);

  typedef enum logic [INDEX_W-1:0] {
    REG_LAT_SHIFT   = INDEX_W'(FW_HASH_CONT),
    REG_DEPTH_SHIFT = INDEX_W'(FW_HASH_CONT + 1),
    REG_LAT_DELTA   = INDEX_W'(FW_HASH_CONT + 2),
    REG_DEPTH_DELTA = INDEX_W'(FW_HASH_CONT + 3),
    REG_REFRESH     = INDEX_W'(FW_HASH_CONT + 4),
    REG_TIME_SHIFT  = INDEX_W'(FW_HASH_CONT + 5)
  } reg_e;

  function automatic logic [NUM_REGS-1:0][RB_ADDR_W-1:0] reg_addrs();
    logic [NUM_REGS-1:0][RB_ADDR_W-1:0] addrs;
    for (int r = 0; r < NUM_REGS; r++) begin
      addrs[r] = RB_FW + RB_ADDR_W'(REG_STRIDE * r);
    end
    return addrs;
  endfunction

  typedef struct packed {
    logic [FW_HASH_CONT-1:0]                 sel_valid;
    logic [FW_HASH_CONT-1:0][CONT_IDX_W-1:0] sel_cont;
    fw_config_t                              config_fields;
  } regs_t;

  // ===========================================================================
  // Register bus
  // ===========================================================================
  logic [INDEX_W-1:0] request_reg;
  logic [INDEX_W-1:0] write_reg;
  logic               write;
  logic [       31:0] write_data;
  logic [       31:0] read_data;
  logic               request_sel;
  logic               write_sel;

  mi_rb_slave #(
      .NUM_REGS(NUM_REGS),
      .ADDRS   (reg_addrs())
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

  assign request_sel = 32'(request_reg) < FW_HASH_CONT;
  assign write_sel   = 32'(write_reg) < FW_HASH_CONT;

  // ===========================================================================
  // Registers
  // ===========================================================================
  // A write lands together with the aligned hash selection
  regs_t                                    regs_r;
  regs_t                                    regs_nxt;
  logic  [FW_HASH_CONT-1:0]                 hash_valid_r;
  logic  [FW_HASH_CONT-1:0][CONT_IDX_W-1:0] hash_cont_r;
  logic  [FW_HASH_CONT-1:0]                 hash_valid_nxt;
  logic  [FW_HASH_CONT-1:0][CONT_IDX_W-1:0] hash_cont_nxt;

  always_comb begin
    regs_nxt = regs_r;
    if (write) begin
      if (write_sel) begin
        regs_nxt.sel_valid[write_reg[SEL_INDEX_W-1:0]] = write_data[FW_SEL_VALID_BIT];
        regs_nxt.sel_cont[write_reg[SEL_INDEX_W-1:0]]  = write_data[CONT_IDX_W-1:0];
      end else begin
        case (write_reg)
          REG_LAT_SHIFT:   regs_nxt.config_fields.lat_shift = write_data[FW_LAT_SHIFT_W-1:0];
          REG_DEPTH_SHIFT: regs_nxt.config_fields.depth_shift = write_data[FW_DEPTH_SHIFT_W-1:0];
          REG_LAT_DELTA:   regs_nxt.config_fields.lat_delta = write_data[FW_BUCKET_W-1:0];
          REG_DEPTH_DELTA: regs_nxt.config_fields.depth_delta = write_data[FW_BUCKET_W-1:0];
          REG_REFRESH:     regs_nxt.config_fields.refresh = write_data[FW_STAMP_W-1:0];
          REG_TIME_SHIFT:  regs_nxt.config_fields.time_shift = write_data[FW_TIME_SHIFT_W-1:0];
          default:         regs_nxt = regs_r;
        endcase
      end
    end
  end

  // Read value
  always_comb begin
    read_data = '0;
    if (request_sel) begin
      read_data[FW_SEL_VALID_BIT] = regs_nxt.sel_valid[request_reg[SEL_INDEX_W-1:0]];
      read_data[CONT_IDX_W-1:0]   = regs_nxt.sel_cont[request_reg[SEL_INDEX_W-1:0]];
    end else begin
      case (request_reg)
        REG_LAT_SHIFT:   read_data = 32'(regs_nxt.config_fields.lat_shift);
        REG_DEPTH_SHIFT: read_data = 32'(regs_nxt.config_fields.depth_shift);
        REG_LAT_DELTA:   read_data = 32'(regs_nxt.config_fields.lat_delta);
        REG_DEPTH_DELTA: read_data = 32'(regs_nxt.config_fields.depth_delta);
        REG_REFRESH:     read_data = 32'(regs_nxt.config_fields.refresh);
        REG_TIME_SHIFT:  read_data = 32'(regs_nxt.config_fields.time_shift);
        default:         read_data = '0;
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
      regs_r       <= '0;
      hash_valid_r <= '0;
      hash_cont_r  <= '0;
    end else begin
      regs_r       <= regs_nxt;
      hash_valid_r <= hash_valid_nxt;
      hash_cont_r  <= hash_cont_nxt;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  assign o_hash_valid = hash_valid_r;
  assign o_hash_cont  = hash_cont_r;
  assign o_config     = regs_r.config_fields;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  a_hash_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(
      hash_valid_r
  ) == $countones(
      regs_r.sel_valid
  ))
  else $error("mi_fw_regs: aligned hash selection lost a word");

endmodule
