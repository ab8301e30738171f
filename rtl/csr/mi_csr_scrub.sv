// =============================================================================
// mi_csr_scrub.sv : scrub interval timer and table walk
// =============================================================================

module mi_csr_scrub
  import mi_pkg::*;
  import mi_csr_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_enable,
    input  logic                          i_sweep_active,
    input  logic   [SCRUB_INTERVAL_W-1:0] i_interval,
    input  logic                          i_taken,
    output logic                          o_request,
    output maint_t                        o_scrub,
    output logic                          o_long
);

  // ===========================================================================
  // Interval timer
  // ===========================================================================
  // The count restarts when a slot is requested and holds at its end while
  // that slot still waits, so a delayed slot postpones the next one instead
  // of dropping it.
  logic [SCRUB_INTERVAL_W-1:0] count_r;
  logic                        waiting_r;
  logic                        request_r;
  logic [SCRUB_INTERVAL_W-1:0] last_count;
  logic                        running;
  logic                        fire;

  always_comb begin
    last_count = ((i_interval < SCRUB_INTERVAL_MIN) ? SCRUB_INTERVAL_MIN : i_interval) - 1'b1;
    running    = i_enable && !i_sweep_active;
    fire       = running && !waiting_r && (count_r >= last_count);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r   <= '0;
      waiting_r <= 1'b0;
      request_r <= 1'b0;
    end else begin
      request_r <= fire;
      waiting_r <= fire || (waiting_r && !i_taken);
      if (!running || fire) begin
        count_r <= '0;
      end else if (count_r < last_count) begin
        count_r <= count_r + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Walk position
  // ===========================================================================
  walk_table_e                    table_r;
  logic        [ CMD_STAGE_W-1:0] stage_r;
  logic                           bank_r;
  logic        [    EM_ROW_W-1:0] row_r;
  logic        [EM_IDX_WAY_W-1:0] way_r;
  logic        [WALK_INDEX_W-1:0] index_r;

  logic                           last_way;
  logic                           last_row;
  logic                           last_index;
  logic                           last_stage;

  function automatic logic is_last(input logic [WALK_INDEX_W-1:0] index, input int depth);
    return 32'(index) == 32'(depth - 1);
  endfunction

  always_comb begin
    last_way   = 32'(way_r) == 32'(EM_WAYS - 1);
    last_row   = 32'(row_r) == 32'(EM_ROWS - 1);
    last_stage = 32'(stage_r) == 32'(NUM_STAGES - 1);
    case (table_r)
      WALK_TCM_RES: last_index = is_last(index_r, TCM_ENTRIES);
      WALK_ACT:     last_index = is_last(index_r, ACT_PROGS);
      WALK_SAL:     last_index = is_last(index_r, SAL_WORDS);
      default:      last_index = is_last(index_r, FW_WORDS);
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      table_r <= WALK_EM;
      stage_r <= '0;
      bank_r  <= 1'b0;
      row_r   <= '0;
      way_r   <= '0;
      index_r <= '0;
    end else if (i_taken) begin
      if (table_r == WALK_EM) begin
        // exact match by bank, row and way
        way_r <= last_way ? '0 : way_r + 1'b1;
        if (last_way) begin
          row_r <= last_row ? '0 : row_r + 1'b1;
          if (last_row) begin
            bank_r <= !bank_r;
            if (bank_r) begin
              table_r <= WALK_TCM_RES;
            end
          end
        end
      end else begin
        index_r <= last_index ? '0 : index_r + 1'b1;
        if (last_index) begin
          case (table_r)
            WALK_TCM_RES: table_r <= WALK_ACT;
            WALK_ACT:     table_r <= WALK_SAL;
            WALK_SAL: begin
              table_r <= last_stage ? WALK_FW : WALK_EM;
              stage_r <= last_stage ? '0 : stage_r + 1'b1;
            end
            default:      table_r <= WALK_EM;
          endcase
        end
      end
    end
  end

  // ===========================================================================
  // Slot
  // ===========================================================================
  always_comb begin
    o_scrub       = '0;
    o_scrub.op    = MOP_SCRUB;
    o_scrub.stage = stage_r;
    o_long        = 1'b0;
    case (table_r)
      WALK_EM: begin
        o_scrub.table_id                            = TBL_EM;
        o_scrub.index[EM_IDX_BANK]                  = bank_r;
        o_scrub.index[EM_IDX_ROW_LSB+:EM_IDX_ROW_W] = EM_IDX_ROW_W'(row_r);
        o_scrub.index[EM_IDX_WAY_W-1:0]             = way_r;
        o_long                                      = 1'b1;
      end
      WALK_TCM_RES: begin
        o_scrub.table_id = TBL_TCM_RES;
        o_scrub.index    = MAINT_IDX_W'(index_r);
        o_long           = 1'b1;
      end
      WALK_ACT: begin
        o_scrub.table_id = TBL_ACT;
        o_scrub.index    = MAINT_IDX_W'(index_r);
        o_long           = 1'b1;
      end
      WALK_SAL: begin
        o_scrub.table_id = TBL_SAL;
        o_scrub.index    = MAINT_IDX_W'(index_r);
      end
      default: begin
        // flow records go by word, named by the first record of the word
        o_scrub.table_id = TBL_FW_REC;
        o_scrub.stage    = '0;
        o_scrub.index    = MAINT_IDX_W'({index_r, {FW_RECORDS_PER_WORD_LOG2{1'b0}}});
      end
    endcase
  end

  assign o_request = request_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_taken_when_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_taken |-> waiting_r && !request_r)
  else $error("mi_csr_scrub: slot taken with none waiting");

  a_one_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) request_r |-> waiting_r)
  else $error("mi_csr_scrub: request without a waiting slot");

  a_position_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) waiting_r && !$past(
      i_taken
  ) |-> $stable(
      o_scrub
  ))
  else $error("mi_csr_scrub: walk position changed while its slot waits");

  a_em_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    table_r == WALK_EM |-> 32'(way_r) < 32'(EM_WAYS))
  else $error("mi_csr_scrub: exact-match way %0d out of range", way_r);
`endif

endmodule
