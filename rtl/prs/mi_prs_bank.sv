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
  // Register map
  // ===========================================================================
  localparam logic [2:0] BANK_REGION = 3'b001;
  localparam int OFF_W = 12;
  localparam int CMAP_IDX_W = $clog2(NUM_CONT);

  localparam logic [2:0] REG_KEY = 3'd0;
  localparam logic [2:0] REG_KEYX = 3'd1;
  localparam logic [2:0] REG_MASK = 3'd2;
  localparam logic [2:0] REG_MASKX = 3'd3;
  localparam logic [2:0] REG_NEXT = 3'd4;
  localparam logic [2:0] REG_LEN = 3'd5;

  localparam logic [3:0] CMAP_PAGE = 4'h8;
  localparam logic [OFF_W-3:0] WORD_INIT = 10'h240;
  localparam logic [OFF_W-3:0] WORD_SHIM_PORT = 10'h241;
  localparam logic [OFF_W-3:0] WORD_SHIM_DSCP = 10'h242;

  // ===========================================================================
  // Decode
  // ===========================================================================
  logic                       req_bank;
  logic      [     OFF_W-1:0] offset;
  logic      [  PG_IDX_W-1:0] graph_index;
  logic      [           2:0] graph_reg;
  logic      [CMAP_IDX_W-1:0] cmap_index;
  logic                       is_graph;
  logic                       is_cmap;
  logic                       is_init;
  logic                       is_port;
  logic                       is_dscp;
  logic                       mine;
  logic                       refuse;
  logic                       do_write;
  logic                       active_r;
  prs_bank_t [           1:0] bank_r;

  assign req_bank    = i_rb_req.addr[OFF_W];
  assign offset      = i_rb_req.addr[OFF_W-1:0];
  assign graph_index = offset[5+:PG_IDX_W];
  assign graph_reg   = offset[4:2];
  assign cmap_index  = offset[2+:CMAP_IDX_W];

  // Byte lanes are not decoded, word addresses only
  logic unused_lanes;
  assign unused_lanes = ^offset[1:0];

  assign is_graph = !offset[11] && (32'(offset[10:5]) < PG_ENTRIES);
  assign is_cmap = (offset[11:8] == CMAP_PAGE) && (32'(offset[7:2]) < NUM_CONT);
  assign is_init = (offset[OFF_W-1:2] == WORD_INIT);
  assign is_port = (offset[OFF_W-1:2] == WORD_SHIM_PORT);
  assign is_dscp = (offset[OFF_W-1:2] == WORD_SHIM_DSCP);

  assign mine = i_rb_req.valid && (i_rb_req.addr[15:13] == BANK_REGION) &&
      (is_graph || is_cmap || is_init || is_port || is_dscp);
  assign refuse = i_rb_req.write && (req_bank == active_r || i_switch_pending);
  assign do_write = mine && i_rb_req.write && !refuse;

  // ===========================================================================
  // Write and read selects
  // ===========================================================================
  localparam int PG_ENTRY_W = $bits(pg_entry_t);
  localparam int CMAP_ENTRY_W = $bits(cmap_entry_t);

  logic [           1:0] bank_write;
  logic [PG_ENTRIES-1:0] graph_hit;
  logic [  NUM_CONT-1:0] cmap_hit;

  assign bank_write[0] = do_write && !req_bank;
  assign bank_write[1] = do_write && req_bank;

  always_comb begin
    for (int e = 0; e < PG_ENTRIES; e++) begin
      graph_hit[e] = (graph_index == PG_IDX_W'(e));
    end
    for (int c = 0; c < NUM_CONT; c++) begin
      cmap_hit[c] = (cmap_index == CMAP_IDX_W'(c));
    end
  end

  // ===========================================================================
  // Storage
  // ===========================================================================
  // Writes land at the edge that ends the request cycle, so a read in the
  // following cycle already returns the new value. Every write goes to a
  // constant bank and entry under its own enable, because a field write at a
  // variable index becomes a shifter across the whole bank.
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
        // Parse graph
        for (int e = 0; e < PG_ENTRIES; e++) begin
          if (bank_write[b] && is_graph && graph_hit[e]) begin
            case (graph_reg)
              REG_KEY: begin
                bank_r[b].graph[e].value.lookahead <= i_rb_req.wdata;
              end
              REG_KEYX: begin
                bank_r[b].graph[e].valid            <= i_rb_req.wdata[31];
                bank_r[b].graph[e].value.state      <= i_rb_req.wdata[7:0];
                bank_r[b].graph[e].value.port_match <= i_rb_req.wdata[8];
                bank_r[b].graph[e].value.dscp_match <= i_rb_req.wdata[9];
              end
              REG_MASK: begin
                bank_r[b].graph[e].mask.lookahead <= i_rb_req.wdata;
              end
              REG_MASKX: begin
                bank_r[b].graph[e].mask.state      <= i_rb_req.wdata[7:0];
                bank_r[b].graph[e].mask.port_match <= i_rb_req.wdata[8];
                bank_r[b].graph[e].mask.dscp_match <= i_rb_req.wdata[9];
              end
              REG_NEXT: begin
                bank_r[b].graph[e].next_state   <= i_rb_req.wdata[7:0];
                bank_r[b].graph[e].next_key_off <= i_rb_req.wdata[15:8];
                bank_r[b].graph[e].next_len_off <= i_rb_req.wdata[23:16];
                bank_r[b].graph[e].inst         <= i_rb_req.wdata[24+:INST_W];
                bank_r[b].graph[e].hclass       <= hdr_class_e'(i_rb_req.wdata[30:28]);
              end
              REG_LEN: begin
                bank_r[b].graph[e].len_base  <= i_rb_req.wdata[7:0];
                bank_r[b].graph[e].len_mask  <= i_rb_req.wdata[15:8];
                bank_r[b].graph[e].len_shift <= i_rb_req.wdata[18:16];
                bank_r[b].graph[e].len_scale <= i_rb_req.wdata[22:20];
              end
              default: ;
            endcase
          end
        end

        // Container map
        for (int c = 0; c < NUM_CONT; c++) begin
          if (bank_write[b] && is_cmap && cmap_hit[c]) begin
            bank_r[b].cmap[c].byte_mask <= i_rb_req.wdata[3:0];
            bank_r[b].cmap[c].word      <= i_rb_req.wdata[9:4];
            bank_r[b].cmap[c].inst      <= i_rb_req.wdata[10+:INST_W];
            bank_r[b].cmap[c].valid     <= i_rb_req.wdata[31];
          end
        end

        // Start state and shim match
        if (bank_write[b] && is_init) begin
          bank_r[b].init.state   <= i_rb_req.wdata[7:0];
          bank_r[b].init.key_off <= i_rb_req.wdata[15:8];
          bank_r[b].init.len_off <= i_rb_req.wdata[23:16];
        end
        if (bank_write[b] && is_port) begin
          bank_r[b].shim_port <= i_rb_req.wdata[15:0];
        end
        if (bank_write[b] && is_dscp) begin
          bank_r[b].dscp.value <= i_rb_req.wdata[5:0];
          bank_r[b].dscp.mask  <= i_rb_req.wdata[13:8];
        end
      end
    end
  end

  // ===========================================================================
  // Read data
  // ===========================================================================
  pg_entry_t   [ 1:0] bank_entry;
  cmap_entry_t [ 1:0] bank_cmap;
  pg_entry_t          read_entry;
  cmap_entry_t        read_cmap;
  prs_init_t          read_init;
  logic        [15:0] read_port;
  prs_dscp_t          read_dscp;
  logic        [31:0] rdata;

  // Entry per bank as an AND-OR of the decoded index, then the bank
  always_comb begin
    bank_entry = '0;
    bank_cmap  = '0;
    for (int b = 0; b < 2; b++) begin
      for (int e = 0; e < PG_ENTRIES; e++) begin
        bank_entry[b] = bank_entry[b] | (bank_r[b].graph[e] & {PG_ENTRY_W{graph_hit[e]}});
      end
      for (int c = 0; c < NUM_CONT; c++) begin
        bank_cmap[b] = bank_cmap[b] | (bank_r[b].cmap[c] & {CMAP_ENTRY_W{cmap_hit[c]}});
      end
    end
  end

  assign read_entry = req_bank ? bank_entry[1] : bank_entry[0];
  assign read_cmap  = req_bank ? bank_cmap[1] : bank_cmap[0];
  assign read_init  = req_bank ? bank_r[1].init : bank_r[0].init;
  assign read_port  = req_bank ? bank_r[1].shim_port : bank_r[0].shim_port;
  assign read_dscp  = req_bank ? bank_r[1].dscp : bank_r[0].dscp;

  always_comb begin
    rdata = '0;
    if (is_graph) begin
      case (graph_reg)
        REG_KEY:  rdata = read_entry.value.lookahead;
        REG_KEYX: begin
          rdata[31]  = read_entry.valid;
          rdata[9]   = read_entry.value.dscp_match;
          rdata[8]   = read_entry.value.port_match;
          rdata[7:0] = read_entry.value.state;
        end
        REG_MASK: rdata = read_entry.mask.lookahead;
        REG_MASKX: begin
          rdata[9]   = read_entry.mask.dscp_match;
          rdata[8]   = read_entry.mask.port_match;
          rdata[7:0] = read_entry.mask.state;
        end
        REG_NEXT: begin
          rdata[30:28] = read_entry.hclass;
          rdata[24+:INST_W] = read_entry.inst;
          rdata[23:16] = read_entry.next_len_off;
          rdata[15:8] = read_entry.next_key_off;
          rdata[7:0] = read_entry.next_state;
        end
        REG_LEN: begin
          rdata[22:20] = read_entry.len_scale;
          rdata[18:16] = read_entry.len_shift;
          rdata[15:8]  = read_entry.len_mask;
          rdata[7:0]   = read_entry.len_base;
        end
        default:  rdata = '0;
      endcase
    end else if (is_cmap) begin
      rdata[31] = read_cmap.valid;
      rdata[10+:INST_W] = read_cmap.inst;
      rdata[9:4] = read_cmap.word;
      rdata[3:0] = read_cmap.byte_mask;
    end else if (is_init) begin
      rdata[23:16] = read_init.len_off;
      rdata[15:8]  = read_init.key_off;
      rdata[7:0]   = read_init.state;
    end else if (is_port) begin
      rdata[15:0] = read_port;
    end else if (is_dscp) begin
      rdata[13:8] = read_dscp.mask;
      rdata[5:0]  = read_dscp.value;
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
  assert property (@(posedge i_clk) disable iff (!i_rst_n) do_write |-> req_bank != active_r)
  else $error("mi_prs_bank: write to the active bank");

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
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot(graph_hit) && $onehot(cmap_hit))
  else $error("mi_prs_bank: entry select not one-hot");

endmodule
