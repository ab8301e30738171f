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

  // ===========================================================================
  // Address map
  // ===========================================================================
  // Register r of the slave is kind r / 2 of bank r % 2. The graph entries
  // and the container map are ranges of words.
  localparam int NUM_KINDS = 5;
  localparam int NUM_REGS = 2 * NUM_KINDS;
  localparam int INDEX_W = $clog2(NUM_REGS);
  localparam int KIND_W = INDEX_W - 1;
  localparam int GRAPH_WORD_W = PG_IDX_W + PG_REG_W;
  localparam int WORD_W = (GRAPH_WORD_W > CMAP_IDX_W) ? GRAPH_WORD_W : CMAP_IDX_W;

  typedef enum logic [KIND_W-1:0] {
    KIND_GRAPH = KIND_W'(0),
    KIND_CMAP  = KIND_W'(1),
    KIND_INIT  = KIND_W'(2),
    KIND_PORT  = KIND_W'(3),
    KIND_DSCP  = KIND_W'(4)
  } kind_e;

  localparam int KIND_OFFSET[NUM_KINDS] = '{0, OFF_CMAP, OFF_INIT, OFF_SHIM_PORT, OFF_SHIM_DSCP};
  localparam int KIND_WORDS[NUM_KINDS] = '{
      PG_ENTRIES * PG_ENTRY_BYTES >> REG_WORD_LSB,
      CONT_BYTES * NUM_CONT >> REG_WORD_LSB,
      1,
      1,
      1
  };

  typedef logic [NUM_REGS-1:0][RB_ADDR_W-1:0] reg_addrs_t;
  typedef int reg_words_t[NUM_REGS];

  function automatic reg_addrs_t reg_addrs();
    reg_addrs_t addrs;
    for (int r = 0; r < NUM_REGS; r++) begin
      addrs[r] = RB_PRS_BANK + RB_ADDR_W'((r % 2) * RB_PRS_SZ + KIND_OFFSET[r/2]);
    end
    return addrs;
  endfunction

  function automatic reg_words_t reg_words();
    reg_words_t words;
    for (int r = 0; r < NUM_REGS; r++) begin
      words[r] = KIND_WORDS[r/2];
    end
    return words;
  endfunction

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

  function automatic reg_sel_t select(input logic [INDEX_W-1:0] index,
                                      input logic [WORD_W-1:0] word);
    reg_sel_t sel;
    kind_e    kind;
    kind            = kind_e'(index[INDEX_W-1:1]);
    sel.bank        = index[0];
    sel.is_graph    = (kind == KIND_GRAPH);
    sel.is_cmap     = (kind == KIND_CMAP);
    sel.is_init     = (kind == KIND_INIT);
    sel.is_port     = (kind == KIND_PORT);
    sel.is_dscp     = (kind == KIND_DSCP);
    sel.graph_index = word[PG_REG_W+:PG_IDX_W];
    sel.graph_reg   = pg_reg_e'(word[PG_REG_W-1:0]);
    sel.cmap_index  = word[CMAP_IDX_W-1:0];
    return sel;
  endfunction

  // ===========================================================================
  // Register bus
  // ===========================================================================
  // A write to the active bank, or to either bank while a switch is pending,
  // is refused. A write is held for the response cycle and lands at the edge
  // that ends it. A read in that cycle is answered from the entry as the
  // held write leaves it.
  logic [INDEX_W-1:0] request_reg;
  logic [ WORD_W-1:0] request_word;
  logic               refuse;
  logic [       31:0] rdata;
  logic               write;
  logic [INDEX_W-1:0] write_reg;
  logic [ WORD_W-1:0] write_word;
  logic [       31:0] write_data;
  reg_sel_t           req;
  reg_sel_t           held;
  logic               active_r;

  mi_rb_slave #(
      .NUM_REGS(NUM_REGS),
      .ADDRS   (reg_addrs()),
      .WORDS   (reg_words()),
      .WORD_W  (WORD_W)
  ) u_slave (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_rb_req     (i_rb_req),
      .o_rb_rsp     (o_rb_rsp),
      .o_index      (request_reg),
      .o_word       (request_word),
      .i_refuse     (refuse),
      .i_rdata      (rdata),
      .o_write      (write),
      .o_write_index(write_reg),
      .o_write_word (write_word),
      .o_write_data (write_data)
  );

  assign req    = select(request_reg, request_word);
  assign held   = select(write_reg, write_word);
  assign refuse = i_rb_req.write && (req.bank == active_r || i_switch_pending);

  logic [           1:0] bank_write;
  logic [PG_ENTRIES-1:0] graph_hit;
  logic [  NUM_CONT-1:0] cmap_hit;

  assign bank_write[0] = write && !held.bank;
  assign bank_write[1] = write && held.bank;

  always_comb begin
    for (int e = 0; e < PG_ENTRIES; e++) begin
      graph_hit[e] = held.is_graph && (held.graph_index == PG_IDX_W'(e));
    end
    for (int c = 0; c < NUM_CONT; c++) begin
      cmap_hit[c] = held.is_cmap && (held.cmap_index == CMAP_IDX_W'(c));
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
            bank_r[b].graph[e] <= pg_write(bank_r[b].graph[e], held.graph_reg, write_data);
          end
        end
        for (int c = 0; c < NUM_CONT; c++) begin
          if (bank_write[b] && cmap_hit[c]) begin
            bank_r[b].cmap[c] <= cmap_write(write_data);
          end
        end
        if (bank_write[b] && held.is_init) begin
          bank_r[b].init.state   <= write_data[NEXT_STATE_LSB+:PG_STATE_W];
          bank_r[b].init.key_off <= write_data[NEXT_KEY_OFF_LSB+:PG_OFF_W];
          bank_r[b].init.len_off <= write_data[NEXT_LEN_OFF_LSB+:PG_OFF_W];
        end
        if (bank_write[b] && held.is_port) begin
          bank_r[b].shim_port <= write_data[SHIM_PORT_LSB+:SHIM_PORT_W];
        end
        if (bank_write[b] && held.is_dscp) begin
          bank_r[b].dscp.value <= write_data[DSCP_VALUE_LSB+:DSCP_W];
          bank_r[b].dscp.mask  <= write_data[DSCP_MASK_LSB+:DSCP_W];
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
  assign forward = write && held.bank == req.bank;
  assign forward_entry = forward &&
      ((held.is_graph && req.is_graph && held.graph_index == req.graph_index) ||
       (held.is_cmap && req.is_cmap && held.cmap_index == req.cmap_index));

  always_comb begin
    read_entry = req.bank ? bank_entry[1] : bank_entry[0];
    read_cmap  = req.bank ? bank_cmap[1] : bank_cmap[0];
    if (forward_entry) begin
      read_entry = pg_write(read_entry, held.graph_reg, write_data);
      read_cmap  = cmap_write(write_data);
    end

    rdata = '0;
    if (req.is_graph) begin
      rdata = pg_read(read_entry, req.graph_reg);
    end else if (req.is_cmap) begin
      rdata = cmap_read(read_cmap);
    end else if (req.is_init) begin
      rdata = (forward && held.is_init) ? write_data & INIT_BITS : init_read(read_init);
    end else if (req.is_port) begin
      rdata = (forward && held.is_port) ? write_data & PORT_BITS :
          32'(read_port) << SHIM_PORT_LSB;
    end else if (req.is_dscp) begin
      rdata = (forward && held.is_dscp) ? write_data & DSCP_BITS : dscp_read(read_dscp);
    end
  end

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
  assert property (@(posedge i_clk) disable iff (!i_rst_n) write |-> $past(req.bank != active_r))
  else $error("mi_prs_bank: write to the active bank");

  a_held_inactive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      write |-> held.bank != active_r)
  else $error("mi_prs_bank: held write lands on the active bank");

  a_switch_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_bank_switch |-> i_switch_pending)
  else $error("mi_prs_bank: bank switch slot without a pending request");

  a_active_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_bank_switch |=> $stable(active_r))
  else $error("mi_prs_bank: active bank changed without a switch slot");

  a_rsp_only_mine :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rb_rsp.err |-> o_rb_rsp.ack)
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
