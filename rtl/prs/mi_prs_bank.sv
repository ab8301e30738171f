// =============================================================================
// mi_prs_bank.sv : parse bank registers and active bank
// =============================================================================

module mi_prs_bank
  import mi_pkg::*;
  import mi_prs_pkg::*;
(
    input  logic            i_clk,
    input  logic            i_rst_n,
    input  rb_req_t         i_rb_req,
    output rb_rsp_t         o_rb_rsp,
    input  logic            i_switch_pending,
    input  logic            i_bank_switch,
    output prs_bank_t [1:0] o_banks,
    output logic            o_active_bank
);

  // Register addressed by a request or a held write
  typedef struct packed {
    logic                  bank;
    logic                  is_graph;
    logic                  is_cmap;
    logic                  is_init;
    logic                  is_port;
    logic                  is_dscp;
    logic [PG_IDX_W-1:0]   graph_index;
    pg_reg_e               graph_reg;
    logic [CMAP_IDX_W-1:0] cmap_index;
  } reg_sel_t;

  typedef struct packed {
    logic        valid;
    reg_sel_t    sel;
    logic [31:0] data;
  } held_write_t;

  localparam int WORD_W = BANK_OFF_W - REG_WORD_LSB;

  function automatic reg_sel_t decode(input logic [RB_ADDR_W-1:0] addr);
    reg_sel_t                  sel;
    logic     [BANK_OFF_W-1:0] offset;
    offset          = addr[BANK_OFF_W-1:0];
    sel.bank        = addr[BANK_OFF_W];
    sel.is_graph    = 32'(offset) < PG_ENTRIES * PG_ENTRY_BYTES;
    sel.is_cmap     = 32'(offset) >= OFF_CMAP && 32'(offset) < OFF_CMAP + CONT_BYTES * NUM_CONT;
    sel.is_init     = offset[BANK_OFF_W-1:REG_WORD_LSB] == WORD_W'(OFF_INIT >> REG_WORD_LSB);
    sel.is_port     = offset[BANK_OFF_W-1:REG_WORD_LSB] == WORD_W'(OFF_SHIM_PORT >> REG_WORD_LSB);
    sel.is_dscp     = offset[BANK_OFF_W-1:REG_WORD_LSB] == WORD_W'(OFF_SHIM_DSCP >> REG_WORD_LSB);
    sel.graph_index = offset[PG_ENTRY_LSB+:PG_IDX_W];
    sel.graph_reg   = pg_reg_e'(offset[REG_WORD_LSB+:PG_REG_W]);
    sel.cmap_index  = offset[REG_WORD_LSB+:CMAP_IDX_W];
    return sel;
  endfunction

  // ===========================================================================
  // Decode
  // ===========================================================================
  reg_sel_t req;
  logic     mine;
  logic     refuse;
  logic     do_write;
  logic     active_r;

  assign req = decode(i_rb_req.addr);

  // Byte lanes are not decoded, word addresses only
  logic unused_lanes;
  assign unused_lanes = ^i_rb_req.addr[REG_WORD_LSB-1:0];

  assign mine = i_rb_req.valid && (i_rb_req.addr[RB_ADDR_W-1:BANK_REGION_LSB] == BANK_REGION) &&
      (req.is_graph || req.is_cmap || req.is_init || req.is_port || req.is_dscp);
  assign refuse = i_rb_req.write && (req.bank == active_r || i_switch_pending);
  assign do_write = mine && i_rb_req.write && !refuse;

  // ===========================================================================
  // Held write
  // ===========================================================================
  // A write is held for the response cycle and lands at the edge that ends
  // it. A read in that cycle is answered from the entry as the held write
  // leaves it.
  held_write_t held_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= '0;
    end else begin
      held_r.valid <= do_write;
      held_r.sel   <= req;
      held_r.data  <= i_rb_req.wdata;
    end
  end

  logic [           1:0] bank_write;
  logic [PG_ENTRIES-1:0] graph_hit;
  logic [  NUM_CONT-1:0] cmap_hit;

  assign bank_write[0] = held_r.valid && !held_r.sel.bank;
  assign bank_write[1] = held_r.valid && held_r.sel.bank;

  always_comb begin
    for (int e = 0; e < PG_ENTRIES; e++) begin
      graph_hit[e] = held_r.sel.is_graph && (held_r.sel.graph_index == PG_IDX_W'(e));
    end
    for (int c = 0; c < NUM_CONT; c++) begin
      cmap_hit[c] = held_r.sel.is_cmap && (held_r.sel.cmap_index == CMAP_IDX_W'(c));
    end
  end

  // ===========================================================================
  // Storage
  // ===========================================================================
  // Every write goes to a constant bank and entry under its own enable,
  // because a field write at a variable index becomes a shifter across the
  // whole bank.
  prs_bank_t [1:0] bank_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int b = 0; b < 2; b++) begin
        for (int e = 0; e < PG_ENTRIES; e++) begin
          bank_r[b].graph[e] <= '0;
        end
        for (int c = 0; c < NUM_CONT; c++) begin
          bank_r[b].cmap[c] <= '0;
        end
        bank_r[b].init      <= '0;
        bank_r[b].shim_port <= '0;
        bank_r[b].dscp      <= '0;
      end
    end else begin
      for (int b = 0; b < 2; b++) begin
        for (int e = 0; e < PG_ENTRIES; e++) begin
          if (bank_write[b] && graph_hit[e]) begin
            bank_r[b].graph[e] <= pg_write(bank_r[b].graph[e], held_r.sel.graph_reg, held_r.data);
          end
        end
        for (int c = 0; c < NUM_CONT; c++) begin
          if (bank_write[b] && cmap_hit[c]) begin
            bank_r[b].cmap[c] <= cmap_write(held_r.data);
          end
        end
        if (bank_write[b] && held_r.sel.is_init) begin
          bank_r[b].init.state   <= held_r.data[NEXT_STATE_LSB+:PG_STATE_W];
          bank_r[b].init.key_off <= held_r.data[NEXT_KEY_OFF_LSB+:PG_OFF_W];
          bank_r[b].init.len_off <= held_r.data[NEXT_LEN_OFF_LSB+:PG_OFF_W];
        end
        if (bank_write[b] && held_r.sel.is_port) begin
          bank_r[b].shim_port <= held_r.data[SHIM_PORT_LSB+:SHIM_PORT_W];
        end
        if (bank_write[b] && held_r.sel.is_dscp) begin
          bank_r[b].dscp.value <= held_r.data[DSCP_VALUE_LSB+:DSCP_W];
          bank_r[b].dscp.mask  <= held_r.data[DSCP_MASK_LSB+:DSCP_W];
        end
      end
    end
  end

  // ===========================================================================
  // Read data
  // ===========================================================================
  localparam int PG_ENTRY_W = $bits(pg_entry_t);
  localparam int CMAP_ENTRY_W = $bits(cmap_entry_t);

  // A single register reads back as the written word under these bits
  localparam logic [31:0] INIT_BITS = init_read('1);
  localparam logic [31:0] PORT_BITS = 32'({SHIM_PORT_W{1'b1}}) << SHIM_PORT_LSB;
  localparam logic [31:0] DSCP_BITS = dscp_read('1);

  logic        [ PG_ENTRIES-1:0] read_graph_hit;
  logic        [   NUM_CONT-1:0] read_cmap_hit;
  pg_entry_t   [            1:0] bank_entry;
  cmap_entry_t [            1:0] bank_cmap;
  pg_entry_t                     read_entry;
  cmap_entry_t                   read_cmap;
  prs_init_t                     read_init;
  logic        [SHIM_PORT_W-1:0] read_port;
  prs_dscp_t                     read_dscp;
  logic                          forward;
  logic                          forward_entry;
  logic        [           31:0] rdata;

  always_comb begin
    for (int e = 0; e < PG_ENTRIES; e++) begin
      read_graph_hit[e] = (req.graph_index == PG_IDX_W'(e));
    end
    for (int c = 0; c < NUM_CONT; c++) begin
      read_cmap_hit[c] = (req.cmap_index == CMAP_IDX_W'(c));
    end
  end

  // Entry per bank as an AND-OR of the decoded index, then the bank
  always_comb begin
    bank_entry = '0;
    bank_cmap  = '0;
    for (int b = 0; b < 2; b++) begin
      for (int e = 0; e < PG_ENTRIES; e++) begin
        bank_entry[b] = bank_entry[b] | (bank_r[b].graph[e] & {PG_ENTRY_W{read_graph_hit[e]}});
      end
      for (int c = 0; c < NUM_CONT; c++) begin
        bank_cmap[b] = bank_cmap[b] | (bank_r[b].cmap[c] & {CMAP_ENTRY_W{read_cmap_hit[c]}});
      end
    end
  end

  assign read_init = req.bank ? bank_r[1].init : bank_r[0].init;
  assign read_port = req.bank ? bank_r[1].shim_port : bank_r[0].shim_port;
  assign read_dscp = req.bank ? bank_r[1].dscp : bank_r[0].dscp;

  // Held write to the bank, and to the graph entry or map entry, of the read
  assign forward = held_r.valid && held_r.sel.bank == req.bank;
  assign forward_entry = forward &&
      ((held_r.sel.is_graph && req.is_graph && held_r.sel.graph_index == req.graph_index) ||
       (held_r.sel.is_cmap && req.is_cmap && held_r.sel.cmap_index == req.cmap_index));

  always_comb begin
    read_entry = req.bank ? bank_entry[1] : bank_entry[0];
    read_cmap  = req.bank ? bank_cmap[1] : bank_cmap[0];
    if (forward_entry) begin
      read_entry = pg_write(read_entry, held_r.sel.graph_reg, held_r.data);
      read_cmap  = cmap_write(held_r.data);
    end

    rdata = '0;
    if (req.is_graph) begin
      rdata = pg_read(read_entry, req.graph_reg);
    end else if (req.is_cmap) begin
      rdata = cmap_read(read_cmap);
    end else if (req.is_init) begin
      rdata = (forward && held_r.sel.is_init) ? held_r.data & INIT_BITS : init_read(read_init);
    end else if (req.is_port) begin
      rdata = (forward && held_r.sel.is_port) ? held_r.data & PORT_BITS :
          32'(read_port) << SHIM_PORT_LSB;
    end else if (req.is_dscp) begin
      rdata = (forward && held_r.sel.is_dscp) ? held_r.data & DSCP_BITS : dscp_read(read_dscp);
    end
  end

  // ===========================================================================
  // Response
  // ===========================================================================
  rb_rsp_t rsp_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_r <= '0;
    end else begin
      rsp_r.ack   <= mine;
      rsp_r.err   <= mine && refuse;
      rsp_r.rdata <= (mine && !i_rb_req.write) ? rdata : '0;
    end
  end

  assign o_rb_rsp = rsp_r;

  // ===========================================================================
  // Active bank
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
    end else if (i_bank_switch) begin
      active_r <= !active_r;
    end
  end

  assign o_banks       = bank_r;
  assign o_active_bank = active_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  a_no_write_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) do_write |-> req.bank != active_r)
  else $error("mi_prs_bank: write to the active bank");

  a_held_inactive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      held_r.valid |-> held_r.sel.bank != active_r)
  else $error("mi_prs_bank: held write lands on the active bank");

  a_switch_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_bank_switch |-> i_switch_pending)
  else $error("mi_prs_bank: bank switch slot without a pending request");

  a_active_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_bank_switch |=> $stable(active_r))
  else $error("mi_prs_bank: active bank changed without a switch slot");

  a_rsp_only_mine :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rsp_r.err |-> rsp_r.ack)
  else $error("mi_prs_bank: error without acknowledge");

  a_select_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot(
      read_graph_hit
  ) && $onehot(
      read_cmap_hit
  ) && $onehot0(
      graph_hit
  ) && $onehot0(
      cmap_hit
  ))
  else $error("mi_prs_bank: entry select not one-hot");

endmodule
