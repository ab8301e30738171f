// =============================================================================
// mi_csr_maint.sv : maintenance slot request queue and returns
// =============================================================================

module mi_csr_maint
  import mi_pkg::*;
  import mi_csr_pkg::*;
(
    input  logic      i_clk,
    input  logic      i_rst_n,
    input  logic      i_sweep_active,
    input  logic      i_cmd_request,
    input  maint_t    i_cmd,
    input  logic      i_bank_request,
    input  logic      i_scrub_request,
    input  maint_t    i_scrub,
    input  logic      i_scrub_long,
    output logic      o_scrub_taken,
    output logic      o_maint_valid,
    output maint_t    o_maint,
    output logic      o_maint_long,
    input  logic      i_maint_ready,
    input  logic      i_maint_done,
    input  maint_op_e i_return_op,
    input  table_e    i_return_table,
    output logic      o_cmd_done,
    output logic      o_bank_done
);

  localparam int COUNT_W = $clog2(MAINT_QUEUE_DEPTH + 1);

  // ===========================================================================
  // Request queue
  // ===========================================================================
  maint_req_e [MAINT_QUEUE_DEPTH-1:0] kind_r;
  logic       [          COUNT_W-1:0] count_r;

  maint_req_e [MAINT_QUEUE_DEPTH-1:0] kind_nxt;
  maint_req_e [MAINT_QUEUE_DEPTH-1:0] shifted;
  logic       [          COUNT_W-1:0] count_nxt;
  logic       [          COUNT_W-1:0] base;
  logic       [          COUNT_W-1:0] scrub_slot;
  logic                               register_push;
  maint_req_e                         register_kind;
  logic                               pop;
  maint_req_e                         head;

  // Table commands and bank switches come from register writes, one per
  // cycle at most. A scrub tick in the same cycle queues behind them.
  always_comb begin
    head          = kind_r[0];
    pop           = o_maint_valid && i_maint_ready;
    register_push = i_cmd_request || i_bank_request;
    register_kind = i_cmd_request ? REQ_CMD : REQ_BANK;

    for (int i = 0; i < MAINT_QUEUE_DEPTH; i++) begin
      if (pop && i < MAINT_QUEUE_DEPTH - 1) begin
        shifted[i] = kind_r[i+1];
      end else begin
        shifted[i] = kind_r[i];
      end
    end

    base       = count_r - COUNT_W'(pop);
    scrub_slot = base + COUNT_W'(register_push);
    kind_nxt   = shifted;
    for (int i = 0; i < MAINT_QUEUE_DEPTH; i++) begin
      if (register_push && COUNT_W'(i) == base) begin
        kind_nxt[i] = register_kind;
      end else if (i_scrub_request && COUNT_W'(i) == scrub_slot) begin
        kind_nxt[i] = REQ_SCRUB;
      end
    end
    count_nxt = scrub_slot + COUNT_W'(i_scrub_request);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      kind_r  <= {MAINT_QUEUE_DEPTH{REQ_CMD}};
      count_r <= '0;
    end else begin
      kind_r  <= kind_nxt;
      count_r <= count_nxt;
    end
  end

  // ===========================================================================
  // Request port
  // ===========================================================================
  // The header path carries no maintenance slot while the sweep runs. mi_rx
  // offers ready from a register whether or not a request is shown, and a
  // request moves on valid and ready.
  always_comb begin
    o_maint_valid = (count_r != '0) && !i_sweep_active;
    o_maint       = '0;
    o_maint_long  = 1'b0;
    case (head)
      REQ_CMD: begin
        o_maint = i_cmd;
      end
      REQ_BANK: begin
        o_maint.op       = MOP_WRITE;
        o_maint.table_id = TBL_BANK;
      end
      default: begin
        o_maint      = i_scrub;
        o_maint_long = i_scrub_long;
      end
    endcase
    o_scrub_taken = pop && (head == REQ_SCRUB);
  end

  // ===========================================================================
  // Returns
  // ===========================================================================
  always_comb begin
    o_bank_done = i_maint_done && (i_return_table == TBL_BANK);
    o_cmd_done  = i_maint_done && (i_return_table != TBL_BANK) && (i_return_op != MOP_SCRUB);
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  logic [MAINT_QUEUE_DEPTH-1:0] is_cmd;
  logic [MAINT_QUEUE_DEPTH-1:0] is_bank;
  logic [MAINT_QUEUE_DEPTH-1:0] is_scrub;

  always_comb begin
    for (int i = 0; i < MAINT_QUEUE_DEPTH; i++) begin
      is_cmd[i]   = (COUNT_W'(i) < count_r) && (kind_r[i] == REQ_CMD);
      is_bank[i]  = (COUNT_W'(i) < count_r) && (kind_r[i] == REQ_BANK);
      is_scrub[i] = (COUNT_W'(i) < count_r) && (kind_r[i] == REQ_SCRUB);
    end
  end

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    int'(count_r) + int'(register_push) + int'(i_scrub_request) - int'(pop)
      <= MAINT_QUEUE_DEPTH)
  else $error("mi_csr_maint: request queue overflow");

  a_one_of_each :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      is_cmd
  ) && $onehot0(
      is_bank
  ) && $onehot0(
      is_scrub
  ))
  else $error("mi_csr_maint: two requests of one kind queued");

  a_no_double_push :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_cmd_request && i_bank_request))
  else $error("mi_csr_maint: command and bank switch requested in one cycle");

  a_request_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_maint_valid && !i_maint_ready |=> o_maint_valid && $stable(
      o_maint
  ) && $stable(
      o_maint_long
  ))
  else $error("mi_csr_maint: request changed before it was taken");

  a_quiet_in_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sweep_active |-> !o_maint_valid)
  else $error("mi_csr_maint: request offered during the sweep");
`endif

endmodule
