// =============================================================================
// mi_csr_table.sv : indirect table access registers and commands
// =============================================================================

module mi_csr_table
  import mi_pkg::*;
  import mi_csr_pkg::*;
(
    input  logic    i_clk,
    input  logic    i_rst_n,
    input  rb_req_t i_rb_req,
    output rb_rsp_t o_rb_rsp,
    output logic    o_cmd_request,
    output maint_t  o_cmd,
    input  logic    i_cmd_done,
    input  maint_t  i_cmd_result,
    output logic    o_busy
);

  localparam int WORD_SEL_W = $clog2(MAINT_WORDS);

  // ===========================================================================
  // Address map
  // ===========================================================================
  // The write and read data words are ranges of MAINT_WORDS words
  localparam int NUM_REGS = 5;
  localparam int INDEX_W = $clog2(NUM_REGS);

  typedef enum logic [INDEX_W-1:0] {
    REG_CMD    = INDEX_W'(0),
    REG_INDEX  = INDEX_W'(1),
    REG_STATUS = INDEX_W'(2),
    REG_WDATA  = INDEX_W'(3),
    REG_RDATA  = INDEX_W'(4)
  } reg_e;

  localparam logic [NUM_REGS-1:0][RB_ADDR_W-1:0] REG_ADDRS = {
    {PAGE_TABLE, TBL_RDATA_OFF},
    {PAGE_TABLE, TBL_WDATA_OFF},
    {PAGE_TABLE, TBL_STATUS_OFF},
    {PAGE_TABLE, TBL_INDEX_OFF},
    {PAGE_TABLE, TBL_CMD_OFF}
  };
  localparam int REG_WORDS[NUM_REGS] = '{1, 1, 1, MAINT_WORDS, MAINT_WORDS};
  localparam logic [NUM_REGS-1:0] WRITABLE = (NUM_REGS'(1) << REG_CMD)
      | (NUM_REGS'(1) << REG_INDEX) | (NUM_REGS'(1) << REG_WDATA);

  // ===========================================================================
  // Command check
  // ===========================================================================
  function automatic logic index_below(input logic [MAINT_IDX_W-1:0] index, input int limit);
    return 32'(index) < 32'(limit);
  endfunction

  function automatic logic command_ok(
      input logic [CMD_OP_W-1:0] op, input logic [CMD_TABLE_W-1:0] table_code,
      input logic [CMD_STAGE_W-1:0] stage, input logic [MAINT_IDX_W-1:0] index);
    logic op_ok;
    logic stage_ok;
    logic em_ok;
    op_ok = (op == CMD_OP_W'(MOP_READ)) || (op == CMD_OP_W'(MOP_WRITE));
    stage_ok = 32'(stage) < 32'(NUM_STAGES);
    em_ok = index[EM_IDX_PAD_LSB+:EM_IDX_PAD_W] == '0
        && 32'(index[EM_IDX_WAY_W-1:0]) < 32'(EM_WAYS)
        && 32'(index[EM_IDX_ROW_LSB+:EM_IDX_ROW_W]) < 32'(EM_ROWS);
    case (table_e'(table_code))
      TBL_EM:       return op_ok && stage_ok && em_ok;
      TBL_TCM:      return op_ok && stage_ok && index_below(index, TCM_ENTRIES);
      TBL_TCM_RES:  return op_ok && stage_ok && index_below(index, TCM_ENTRIES);
      TBL_ACT:      return op_ok && stage_ok && index_below(index, ACT_PROGS);
      TBL_SAL:      return op_ok && stage_ok && index_below(index, SAL_WORDS);
      TBL_FW_REC:   return op_ok && index_below(index, FW_RECORDS);
      TBL_FW_QUEUE: return op_ok && index_below(index, NUM_QUEUES);
      default:      return 1'b0;
    endcase
  endfunction

  // ===========================================================================
  // State
  // ===========================================================================
  logic         [MAINT_IDX_W-1:0]                 index_r;
  logic         [MAINT_WORDS-1:0][AXI_DATA_W-1:0] wdata_r;
  logic         [MAINT_WORDS-1:0][AXI_DATA_W-1:0] rdata_r;
  maint_op_e                                      op_r;
  table_e                                         table_r;
  logic         [CMD_STAGE_W-1:0]                 stage_r;
  logic                                           busy_r;
  logic                                           done_r;
  logic                                           ecc_single_r;
  logic                                           ecc_double_r;
  logic                                           error_r;
  logic                                           request_r;

  logic         [    INDEX_W-1:0]                 request_reg;
  logic         [ WORD_SEL_W-1:0]                 request_word;
  logic                                           refuse;
  logic         [ AXI_DATA_W-1:0]                 read_data;
  logic                                           write;
  logic         [    INDEX_W-1:0]                 write_reg;
  logic         [ WORD_SEL_W-1:0]                 write_word;
  logic         [ AXI_DATA_W-1:0]                 write_data;
  logic                                           cmd_write;
  logic                                           index_write;
  logic                                           wdata_write;
  logic                                           cmd_good;
  logic         [ AXI_DATA_W-1:0]                 status_word;

  // ===========================================================================
  // Register bus
  // ===========================================================================
  // Writes that would change a command in flight are refused while busy
  mi_rb_slave #(
      .NUM_REGS(NUM_REGS),
      .ADDRS   (REG_ADDRS),
      .WORDS   (REG_WORDS),
      .WRITABLE(WRITABLE),
      .WORD_W  (WORD_SEL_W)
  ) u_slave (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_rb_req     (i_rb_req),
      .o_rb_rsp     (o_rb_rsp),
      .o_index      (request_reg),
      .o_word       (request_word),
      .i_refuse     (refuse),
      .i_rdata      (read_data),
      .o_write      (write),
      .o_write_index(write_reg),
      .o_write_word (write_word),
      .o_write_data (write_data)
  );

  assign refuse = i_rb_req.write && busy_r && WRITABLE[request_reg];

  always_comb begin
    status_word                   = '0;
    status_word[TSTAT_BUSY]       = busy_r;
    status_word[TSTAT_DONE]       = done_r;
    status_word[TSTAT_ECC_SINGLE] = ecc_single_r;
    status_word[TSTAT_ECC_DOUBLE] = ecc_double_r;
    status_word[TSTAT_ERROR]      = error_r;
  end

  // ===========================================================================
  // Request cycle
  // ===========================================================================
  always_comb begin
    read_data = '0;
    case (reg_e'(request_reg))
      REG_INDEX:  read_data[MAINT_IDX_W-1:0] = index_r;
      REG_STATUS: read_data = status_word;
      REG_WDATA:  read_data = wdata_r[request_word];
      REG_RDATA:  read_data = rdata_r[request_word];
      default:    read_data = '0;
    endcase
  end

  // ===========================================================================
  // Response cycle
  // ===========================================================================
  assign cmd_write   = write && (reg_e'(write_reg) == REG_CMD);
  assign index_write = write && (reg_e'(write_reg) == REG_INDEX);
  assign wdata_write = write && (reg_e'(write_reg) == REG_WDATA);

  assign cmd_good = command_ok(
      write_data[CMD_OP_LSB+:CMD_OP_W],
      write_data[CMD_TABLE_LSB+:CMD_TABLE_W],
      write_data[CMD_STAGE_LSB+:CMD_STAGE_W],
      index_r
  );

  // ===========================================================================
  // Registers
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      index_r      <= '0;
      wdata_r      <= '0;
      rdata_r      <= '0;
      op_r         <= MOP_READ;
      table_r      <= TBL_EM;
      stage_r      <= '0;
      busy_r       <= 1'b0;
      done_r       <= 1'b0;
      ecc_single_r <= 1'b0;
      ecc_double_r <= 1'b0;
      error_r      <= 1'b0;
      request_r    <= 1'b0;
    end else begin
      request_r <= cmd_write && cmd_good;

      if (index_write) begin
        index_r <= write_data[MAINT_IDX_W-1:0];
      end
      if (wdata_write) begin
        wdata_r[write_word] <= write_data;
      end

      // command start, a bad command completes at once
      if (cmd_write) begin
        op_r         <= maint_op_e'(write_data[CMD_OP_LSB+:CMD_OP_W]);
        table_r      <= table_e'(write_data[CMD_TABLE_LSB+:CMD_TABLE_W]);
        stage_r      <= write_data[CMD_STAGE_LSB+:CMD_STAGE_W];
        busy_r       <= cmd_good;
        done_r       <= !cmd_good;
        error_r      <= !cmd_good;
        ecc_single_r <= 1'b0;
        ecc_double_r <= 1'b0;
      end else if (i_cmd_done) begin
        busy_r       <= 1'b0;
        done_r       <= 1'b1;
        error_r      <= !i_cmd_result.done;
        ecc_single_r <= i_cmd_result.ecc_single;
        ecc_double_r <= i_cmd_result.ecc_double;
        if (op_r == MOP_READ) begin
          rdata_r <= i_cmd_result.data;
        end
      end
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  always_comb begin
    o_cmd          = '0;
    o_cmd.op       = op_r;
    o_cmd.table_id = table_r;
    o_cmd.stage    = stage_r;
    o_cmd.index    = index_r;
    o_cmd.data     = wdata_r;
  end

  assign o_cmd_request = request_r;
  assign o_busy        = busy_r;

  // The returned slot is checked against the command, not its stage
  // verilator lint_off UNUSEDSIGNAL
  logic unused_result;
  assign unused_result = ^i_cmd_result;
  // verilator lint_on UNUSEDSIGNAL

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_done_when_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_cmd_done |-> busy_r && !request_r && !cmd_write)
  else $error("mi_csr_table: command returned with none in flight");

  a_request_when_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) request_r |-> busy_r)
  else $error("mi_csr_table: command requested while not busy");

  a_command_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) busy_r && $past(
      busy_r
  ) |-> $stable(
      o_cmd
  ))
  else $error("mi_csr_table: command changed in flight");

  a_result_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_cmd_done |-> i_cmd_result.op == op_r && i_cmd_result.table_id == table_r
      && i_cmd_result.index == index_r)
  else $error("mi_csr_table: returned slot does not match the command");

  // Requests are RB_LAT + 1 cycles apart, so a held write lands before the
  // next request is answered.
  a_write_lands_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    write |-> !i_rb_req.valid)
  else $error("mi_csr_table: request in the response cycle of a write");
`endif

endmodule
