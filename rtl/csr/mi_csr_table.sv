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
  localparam logic [TBL_WORD_W-1:0] WDATA_FIRST = TBL_WDATA_OFF[PAGE_OFFSET_W-1:WORD_LSB];
  localparam logic [TBL_WORD_W-1:0] RDATA_FIRST = TBL_RDATA_OFF[PAGE_OFFSET_W-1:WORD_LSB];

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
  logic                                           held_cmd_r;
  logic                                           held_index_r;
  logic                                           held_wdata_r;
  logic         [ WORD_SEL_W-1:0]                 held_word_r;
  logic         [ AXI_DATA_W-1:0]                 held_data_r;
  rb_rsp_t                                        rsp_r;

  logic                                           select;
  page_offset_t                                   offset;
  logic         [ TBL_WORD_W-1:0]                 word;
  logic                                           write;
  logic                                           wdata_sel;
  logic                                           rdata_sel;
  logic         [ WORD_SEL_W-1:0]                 wdata_word;
  logic         [ WORD_SEL_W-1:0]                 rdata_word;
  logic         [ TBL_WORD_W-1:0]                 wdata_delta;
  logic         [ TBL_WORD_W-1:0]                 rdata_delta;
  logic                                           cmd_write;
  logic                                           index_write;
  logic                                           wdata_write;
  logic                                           cmd_good;
  logic         [ AXI_DATA_W-1:0]                 status_word;
  rb_rsp_t                                        rsp_nxt;

  // ===========================================================================
  // Decode
  // ===========================================================================
  always_comb begin
    select = i_rb_req.valid && (i_rb_req.addr[RB_ADDR_W-1:PAGE_OFFSET_W] == PAGE_TABLE);
    offset = i_rb_req.addr[PAGE_OFFSET_W-1:0];
    word = offset[PAGE_OFFSET_W-1:WORD_LSB];
    write = i_rb_req.write;

    wdata_delta = word - WDATA_FIRST;
    rdata_delta = word - RDATA_FIRST;
    wdata_sel = (word >= WDATA_FIRST) && (32'(wdata_delta) < 32'(MAINT_WORDS));
    rdata_sel = (word >= RDATA_FIRST) && (32'(rdata_delta) < 32'(MAINT_WORDS));
    wdata_word = wdata_delta[WORD_SEL_W-1:0];
    rdata_word = rdata_delta[WORD_SEL_W-1:0];
  end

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
  // Writes that would change a command in flight are refused while busy. A
  // write taken is held for the response cycle.
  always_comb begin
    cmd_write   = 1'b0;
    index_write = 1'b0;
    wdata_write = 1'b0;
    rsp_nxt     = '0;

    if (select) begin
      rsp_nxt.ack = 1'b1;
      if (offset == TBL_CMD_OFF) begin
        cmd_write   = write && !busy_r;
        rsp_nxt.err = write && busy_r;
      end else if (offset == TBL_INDEX_OFF) begin
        rsp_nxt.rdata[MAINT_IDX_W-1:0] = index_r;
        index_write                    = write && !busy_r;
        rsp_nxt.err                    = write && busy_r;
      end else if (offset == TBL_STATUS_OFF) begin
        rsp_nxt.rdata = status_word;
      end else if (wdata_sel) begin
        rsp_nxt.rdata = wdata_r[wdata_word];
        wdata_write   = write && !busy_r;
        rsp_nxt.err   = write && busy_r;
      end else if (rdata_sel) begin
        rsp_nxt.rdata = rdata_r[rdata_word];
      end else begin
        rsp_nxt.ack = 1'b0;
      end
    end
  end

  // ===========================================================================
  // Response cycle
  // ===========================================================================
  assign cmd_good = command_ok(
      held_data_r[CMD_OP_LSB+:CMD_OP_W],
      held_data_r[CMD_TABLE_LSB+:CMD_TABLE_W],
      held_data_r[CMD_STAGE_LSB+:CMD_STAGE_W],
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
      held_cmd_r   <= 1'b0;
      held_index_r <= 1'b0;
      held_wdata_r <= 1'b0;
      held_word_r  <= '0;
      held_data_r  <= '0;
      rsp_r        <= '0;
    end else begin
      rsp_r        <= rsp_nxt;
      held_cmd_r   <= cmd_write;
      held_index_r <= index_write;
      held_wdata_r <= wdata_write;
      held_word_r  <= wdata_word;
      held_data_r  <= i_rb_req.wdata;
      request_r    <= held_cmd_r && cmd_good;

      if (held_index_r) begin
        index_r <= held_data_r[MAINT_IDX_W-1:0];
      end
      if (held_wdata_r) begin
        wdata_r[held_word_r] <= held_data_r;
      end

      // command start, a bad command completes at once
      if (held_cmd_r) begin
        op_r         <= maint_op_e'(held_data_r[CMD_OP_LSB+:CMD_OP_W]);
        table_r      <= table_e'(held_data_r[CMD_TABLE_LSB+:CMD_TABLE_W]);
        stage_r      <= held_data_r[CMD_STAGE_LSB+:CMD_STAGE_W];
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

  assign o_rb_rsp      = rsp_r;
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
    i_cmd_done |-> busy_r && !request_r && !held_cmd_r)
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
    held_cmd_r || held_index_r || held_wdata_r |-> !i_rb_req.valid)
  else $error("mi_csr_table: request in the response cycle of a write");
`endif

endmodule
