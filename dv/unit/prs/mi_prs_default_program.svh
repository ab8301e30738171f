// =============================================================================
// mi_prs_default_program.svh : default parse graph and container map
// =============================================================================
// Included into a package or module. prs_default_writes() gives the register
// writes of one parse bank as offsets from the bank base (0x2000 or 0x3000).

// =============================================================================
// Parser states
// =============================================================================
localparam int unsigned PS_ACCEPT = 0;
localparam int unsigned PS_ETH = 1;
localparam int unsigned PS_VLAN1 = 2;
localparam int unsigned PS_VLAN2 = 3;
localparam int unsigned PS_IPV4 = 4;
localparam int unsigned PS_IPV6 = 5;
localparam int unsigned PS_HBH = 6;
localparam int unsigned PS_RT = 7;
localparam int unsigned PS_UDP = 8;
localparam int unsigned PS_TCP = 9;
localparam int unsigned PS_VXLAN = 10;
localparam int unsigned PS_GENEVE = 11;
localparam int unsigned PS_IETH = 12;
localparam int unsigned PS_IIPV4 = 13;
localparam int unsigned PS_IIPV6 = 14;
localparam int unsigned PS_IUDP = 15;
localparam int unsigned PS_ITCP = 16;
localparam int unsigned PS_SHIM = 17;
localparam int unsigned PS_TEL = 18;

// =============================================================================
// Header instances
// =============================================================================
// The reduced build has eight instances, so the headers that its program
// leaves out share instance 6.
`ifdef MI_REDUCED
localparam int unsigned PI_ETH = 0;
localparam int unsigned PI_IPV4 = 1;
localparam int unsigned PI_IPV6 = 2;
localparam int unsigned PI_L4 = 3;
localparam int unsigned PI_SHIM = 4;
localparam int unsigned PI_TEL = 5;
localparam int unsigned PI_VLAN1 = 6;
localparam int unsigned PI_VLAN2 = 6;
localparam int unsigned PI_HBH = 6;
localparam int unsigned PI_RT = 6;
localparam int unsigned PI_TUNNEL = 6;
localparam int unsigned PI_IETH = 6;
localparam int unsigned PI_IIPV4 = 6;
localparam int unsigned PI_IIPV6 = 6;
localparam int unsigned PI_IL4 = 6;
localparam int unsigned PI_NONE = 7;
`else
localparam int unsigned PI_ETH = 0;
localparam int unsigned PI_VLAN1 = 1;
localparam int unsigned PI_VLAN2 = 2;
localparam int unsigned PI_IPV4 = 3;
localparam int unsigned PI_IPV6 = 4;
localparam int unsigned PI_HBH = 5;
localparam int unsigned PI_RT = 6;
localparam int unsigned PI_L4 = 7;
localparam int unsigned PI_TUNNEL = 8;
localparam int unsigned PI_IETH = 9;
localparam int unsigned PI_IIPV4 = 10;
localparam int unsigned PI_IIPV6 = 11;
localparam int unsigned PI_IL4 = 12;
localparam int unsigned PI_SHIM = 13;
localparam int unsigned PI_TEL = 14;
localparam int unsigned PI_NONE = 15;
`endif

// =============================================================================
// Bank registers
// =============================================================================
localparam int unsigned PRS_REG_INIT = 32'h900;
localparam int unsigned PRS_REG_SHIM_PORT = 32'h904;
localparam int unsigned PRS_REG_SHIM_DSCP = 32'h908;
localparam int unsigned PRS_REG_CMAP = 32'h800;
localparam int unsigned PRS_ENTRY_BYTES = 32;
localparam int unsigned PRS_GRAPH_ENTRIES = PG_ENTRIES;

localparam int unsigned PRS_DEFAULT_SHIM_PORT = 5001;
localparam int unsigned PRS_DEFAULT_DSCP_VALUE = 'h04;
localparam int unsigned PRS_DEFAULT_DSCP_MASK = 'h04;
localparam int unsigned PRS_PORT_VXLAN = 4789;
localparam int unsigned PRS_PORT_GENEVE = 6081;

typedef struct {
  int unsigned offset;
  int unsigned data;
} prs_reg_write_t;

// One graph entry: the state and key it matches and the state it leads to.
// The header's own length rule, class and instance follow from its state.
typedef struct {
  int unsigned state;
  int unsigned value;
  int unsigned mask;
  bit          port;
  bit          dscp;
  int unsigned next;
} prs_graph_row_t;

typedef struct {
  bit          valid;
  int unsigned inst;
  int unsigned word;
  int unsigned byte_mask;
} prs_cmap_row_t;

typedef struct {
  int unsigned key_off;
  int unsigned len_off;
  int unsigned inst;
  int unsigned hclass;
  int unsigned len_base;
  int unsigned len_mask;
  int unsigned len_shift;
  int unsigned len_scale;
} prs_state_rule_t;

// =============================================================================
// Per-state rules
// =============================================================================
// Offsets are where the next step looks once it is in this state.
function automatic prs_state_rule_t prs_state_rule(input int unsigned state);
  prs_state_rule_t r;
  r = '{
      key_off: 0,
      len_off: 0,
      inst: PI_NONE,
      hclass: 0,
      len_base: 0,
      len_mask: 0,
      len_shift: 0,
      len_scale: 0
  };
  case (state)
    PS_ETH:    r = '{12, 0, PI_ETH, 0, 14, 0, 0, 0};
    PS_VLAN1:  r = '{2, 0, PI_VLAN1, 0, 4, 0, 0, 0};
    PS_VLAN2:  r = '{2, 0, PI_VLAN2, 0, 4, 0, 0, 0};
    PS_IPV4:   r = '{8, 0, PI_IPV4, 1, 0, 'h0F, 0, 2};
    PS_IPV6:   r = '{4, 0, PI_IPV6, 2, 40, 0, 0, 0};
    PS_HBH:    r = '{0, 1, PI_HBH, 0, 8, 'hFF, 0, 3};
    PS_RT:     r = '{0, 1, PI_RT, 0, 8, 'hFF, 0, 3};
    PS_UDP:    r = '{0, 0, PI_L4, 3, 8, 0, 0, 0};
    PS_TCP:    r = '{0, 12, PI_L4, 4, 0, 'hF0, 4, 2};
    PS_VXLAN:  r = '{0, 0, PI_TUNNEL, 0, 8, 0, 0, 0};
    PS_GENEVE: r = '{0, 0, PI_TUNNEL, 0, 8, 'h3F, 0, 2};
    PS_IETH:   r = '{12, 0, PI_IETH, 0, 14, 0, 0, 0};
    PS_IIPV4:  r = '{8, 0, PI_IIPV4, 1, 0, 'h0F, 0, 2};
    PS_IIPV6:  r = '{4, 0, PI_IIPV6, 2, 40, 0, 0, 0};
    PS_IUDP:   r = '{0, 0, PI_IL4, 3, 8, 0, 0, 0};
    PS_ITCP:   r = '{0, 12, PI_IL4, 4, 0, 'hF0, 4, 2};
    PS_SHIM:   r = '{0, 0, PI_SHIM, 5, 4, 0, 0, 0};
    PS_TEL:    r = '{0, 0, PI_TEL, 6, 8, 0, 0, 0};
    default:   ;
  endcase
  return r;
endfunction

// =============================================================================
// Graph
// =============================================================================
function automatic void prs_default_graph(output prs_graph_row_t rows[$]);
  // Ethertype in bits 31:16, IP protocol in 23:16 (IPv4) or 15:8 (IPv6)
  // state     value          mask           port  dscp  next
  rows = {};
`ifdef MI_REDUCED
  // Ethernet, IPv4 or IPv6, UDP or TCP and the telemetry block in 15 entries
  rows.push_back('{PS_ETH, 32'h0800_0000, 32'hFFFF_0000, 0, 0, PS_IPV4});
  rows.push_back('{PS_ETH, 32'h86DD_0000, 32'hFFFF_0000, 0, 0, PS_IPV6});
  rows.push_back('{PS_ETH, 32'h0000_0000, 32'h0000_0000, 0, 0, PS_ACCEPT});
  rows.push_back('{PS_IPV4, 32'h0011_0000, 32'h00FF_0000, 0, 0, PS_UDP});
  rows.push_back('{PS_IPV4, 32'h0006_0000, 32'h00FF_0000, 0, 0, PS_TCP});
  rows.push_back('{PS_IPV4, 32'h0000_0000, 32'h0000_0000, 0, 0, PS_ACCEPT});
  rows.push_back('{PS_IPV6, 32'h0000_1100, 32'h0000_FF00, 0, 0, PS_UDP});
  rows.push_back('{PS_IPV6, 32'h0000_0600, 32'h0000_FF00, 0, 0, PS_TCP});
  rows.push_back('{PS_IPV6, 32'h0000_0000, 32'h0000_0000, 0, 0, PS_ACCEPT});
  rows.push_back('{PS_UDP, 32'h0000_0000, 32'h0000_0000, 1, 0, PS_SHIM});
  rows.push_back('{PS_UDP, 32'h0000_0000, 32'h0000_0000, 0, 0, PS_ACCEPT});
  rows.push_back('{PS_TCP, 32'h0000_0000, 32'h0000_0000, 0, 1, PS_SHIM});
  rows.push_back('{PS_TCP, 32'h0000_0000, 32'h0000_0000, 0, 0, PS_ACCEPT});
  rows.push_back('{PS_SHIM, 32'h0000_0000, 32'h0000_0000, 0, 0, PS_TEL});
  rows.push_back('{PS_TEL, 32'h0000_0000, 32'h0000_0000, 0, 0, PS_ACCEPT});
`else
  rows.push_back('{PS_ETH, 32'h8100_0000, 32'hFFFF_0000, 0, 0, PS_VLAN1});
  rows.push_back('{PS_ETH, 32'h88A8_0000, 32'hFFFF_0000, 0, 0, PS_VLAN1});
  rows.push_back('{PS_ETH, 32'h0800_0000, 32'hFFFF_0000, 0, 0, PS_IPV4});
  rows.push_back('{PS_ETH, 32'h86DD_0000, 32'hFFFF_0000, 0, 0, PS_IPV6});
  rows.push_back('{PS_ETH, 32'h0000_0000, 32'h0000_0000, 0, 0, PS_ACCEPT});
  rows.push_back('{PS_VLAN1, 32'h8100_0000, 32'hFFFF_0000, 0, 0, PS_VLAN2});
  rows.push_back('{PS_VLAN1, 32'h0800_0000, 32'hFFFF_0000, 0, 0, PS_IPV4});
  rows.push_back('{PS_VLAN1, 32'h86DD_0000, 32'hFFFF_0000, 0, 0, PS_IPV6});
  rows.push_back('{PS_VLAN1, 32'h0000_0000, 32'h0000_0000, 0, 0, PS_ACCEPT});
  rows.push_back('{PS_VLAN2, 32'h0800_0000, 32'hFFFF_0000, 0, 0, PS_IPV4});
  rows.push_back('{PS_VLAN2, 32'h86DD_0000, 32'hFFFF_0000, 0, 0, PS_IPV6});
  rows.push_back('{PS_VLAN2, 32'h0000_0000, 32'h0000_0000, 0, 0, PS_ACCEPT});
  rows.push_back('{PS_IPV4, 32'h0011_0000, 32'h00FF_0000, 0, 0, PS_UDP});
  rows.push_back('{PS_IPV4, 32'h0006_0000, 32'h00FF_0000, 0, 0, PS_TCP});
  rows.push_back('{PS_IPV4, 32'h0000_0000, 32'h0000_0000, 0, 0, PS_ACCEPT});
  rows.push_back('{PS_IPV6, 32'h0000_0000, 32'h0000_FF00, 0, 0, PS_HBH});
  rows.push_back('{PS_IPV6, 32'h0000_2B00, 32'h0000_FF00, 0, 0, PS_RT});
  rows.push_back('{PS_IPV6, 32'h0000_1100, 32'h0000_FF00, 0, 0, PS_UDP});
  rows.push_back('{PS_IPV6, 32'h0000_0600, 32'h0000_FF00, 0, 0, PS_TCP});
  rows.push_back('{PS_IPV6, 32'h0000_0000, 32'h0000_0000, 0, 0, PS_ACCEPT});

  // Extension headers carry their next header in bits 31:24
  rows.push_back('{PS_HBH, 32'h2B00_0000, 32'hFF00_0000, 0, 0, PS_RT});
  rows.push_back('{PS_HBH, 32'h1100_0000, 32'hFF00_0000, 0, 0, PS_UDP});
  rows.push_back('{PS_HBH, 32'h0600_0000, 32'hFF00_0000, 0, 0, PS_TCP});
  rows.push_back('{PS_HBH, 32'h0000_0000, 32'h0000_0000, 0, 0, PS_ACCEPT});
  rows.push_back('{PS_RT, 32'h1100_0000, 32'hFF00_0000, 0, 0, PS_UDP});
  rows.push_back('{PS_RT, 32'h0600_0000, 32'hFF00_0000, 0, 0, PS_TCP});
  rows.push_back('{PS_RT, 32'h0000_0000, 32'h0000_0000, 0, 0, PS_ACCEPT});

  // Destination port in bits 15:0, shim port ahead of the tunnels
  rows.push_back('{PS_UDP, 32'h0000_0000, 32'h0000_0000, 1, 0, PS_SHIM});
  rows.push_back('{PS_UDP, PRS_PORT_VXLAN, 32'h0000_FFFF, 0, 0, PS_VXLAN});
  rows.push_back('{PS_UDP, PRS_PORT_GENEVE, 32'h0000_FFFF, 0, 0, PS_GENEVE});
  rows.push_back('{PS_UDP, 32'h0000_0000, 32'h0000_0000, 0, 0, PS_ACCEPT});
  rows.push_back('{PS_TCP, 32'h0000_0000, 32'h0000_0000, 0, 1, PS_SHIM});
  rows.push_back('{PS_TCP, 32'h0000_0000, 32'h0000_0000, 0, 0, PS_ACCEPT});

  // Tunnels, GENEVE protocol type in bits 15:0
  rows.push_back('{PS_VXLAN, 32'h0000_0000, 32'h0000_0000, 0, 0, PS_IETH});
  rows.push_back('{PS_GENEVE, 32'h0000_6558, 32'h0000_FFFF, 0, 0, PS_IETH});
  rows.push_back('{PS_GENEVE, 32'h0000_0000, 32'h0000_0000, 0, 0, PS_ACCEPT});
  rows.push_back('{PS_IETH, 32'h0800_0000, 32'hFFFF_0000, 0, 0, PS_IIPV4});
  rows.push_back('{PS_IETH, 32'h86DD_0000, 32'hFFFF_0000, 0, 0, PS_IIPV6});
  rows.push_back('{PS_IETH, 32'h0000_0000, 32'h0000_0000, 0, 0, PS_ACCEPT});
  rows.push_back('{PS_IIPV4, 32'h0011_0000, 32'h00FF_0000, 0, 0, PS_IUDP});
  rows.push_back('{PS_IIPV4, 32'h0006_0000, 32'h00FF_0000, 0, 0, PS_ITCP});
  rows.push_back('{PS_IIPV4, 32'h0000_0000, 32'h0000_0000, 0, 0, PS_ACCEPT});
  rows.push_back('{PS_IIPV6, 32'h0000_1100, 32'h0000_FF00, 0, 0, PS_IUDP});
  rows.push_back('{PS_IIPV6, 32'h0000_0600, 32'h0000_FF00, 0, 0, PS_ITCP});
  rows.push_back('{PS_IIPV6, 32'h0000_0000, 32'h0000_0000, 0, 0, PS_ACCEPT});
  rows.push_back('{PS_IUDP, 32'h0000_0000, 32'h0000_0000, 1, 0, PS_SHIM});
  rows.push_back('{PS_IUDP, 32'h0000_0000, 32'h0000_0000, 0, 0, PS_ACCEPT});
  rows.push_back('{PS_ITCP, 32'h0000_0000, 32'h0000_0000, 0, 1, PS_SHIM});
  rows.push_back('{PS_ITCP, 32'h0000_0000, 32'h0000_0000, 0, 0, PS_ACCEPT});

  // Telemetry block
  rows.push_back('{PS_SHIM, 32'h0000_0000, 32'h0000_0000, 0, 0, PS_TEL});
  rows.push_back('{PS_TEL, 32'h0000_0000, 32'h0000_0000, 0, 0, PS_ACCEPT});
`endif
endfunction

// =============================================================================
// Container map
// =============================================================================
function automatic void prs_default_cmap(output prs_cmap_row_t rows[$]);
  rows = {};
`ifdef MI_REDUCED
  for (int w = 0; w < 4; w++) rows.push_back('{1, PI_ETH, w, (w == 3) ? 'hC : 'hF});
  rows.push_back('{1, PI_IPV4, 0, 'h5});
  for (int w = 1; w < 5; w++) rows.push_back('{1, PI_IPV4, w, 'hF});
  rows.push_back('{1, PI_IPV6, 2, 'hF});
  for (int w = 0; w < 2; w++) rows.push_back('{1, PI_L4, w, 'hF});
  rows.push_back('{1, PI_SHIM, 0, 'hF});
  rows.push_back('{1, PI_TEL, 0, 'hF});
  rows.push_back('{1, PI_TEL, 1, 'hF});
  rows.push_back('{1, PI_IPV4, 63, 'hF});
`else
  for (int w = 0; w < 4; w++) rows.push_back('{1, PI_ETH, w, (w == 3) ? 'hC : 'hF});
  rows.push_back('{1, PI_VLAN1, 0, 'hF});
  rows.push_back('{1, PI_VLAN2, 0, 'hF});
  for (int w = 0; w < 5; w++) rows.push_back('{1, PI_IPV4, w, 'hF});
  for (int w = 0; w < 10; w++) rows.push_back('{1, PI_IPV6, w, 'hF});
  for (int w = 0; w < 4; w++) rows.push_back('{1, PI_L4, w, 'hF});
  for (int w = 0; w < 2; w++) rows.push_back('{1, PI_TUNNEL, w, 'hF});
  for (int w = 0; w < 4; w++) rows.push_back('{1, PI_IETH, w, (w == 3) ? 'hC : 'hF});
  for (int w = 0; w < 5; w++) rows.push_back('{1, PI_IIPV4, w, 'hF});
  for (int w = 0; w < 10; w++) rows.push_back('{1, PI_IIPV6, w, 'hF});
  for (int w = 0; w < 2; w++) rows.push_back('{1, PI_IL4, w, 'hF});
  rows.push_back('{1, PI_SHIM, 0, 'hF});
  rows.push_back('{1, PI_TEL, 0, 'hF});
  rows.push_back('{1, PI_TEL, 1, 'hF});

  // Partial masks and words that can fall outside the window or frame
  rows.push_back('{1, PI_HBH, 0, 'h8});
  rows.push_back('{1, PI_RT, 0, 'hC});
  rows.push_back('{1, PI_IPV4, 0, 'h5});
  rows.push_back('{1, PI_IPV4, 63, 'hF});
  rows.push_back('{1, PI_ETH, 63, 'hF});
  rows.push_back('{1, PI_TEL, 2, 'hF});
  rows.push_back('{1, PI_NONE, 0, 'hF});
  rows.push_back('{1, PI_L4, 4, 'h3});
  rows.push_back('{1, PI_IL4, 2, 'hF});
`endif
  while (rows.size() < NUM_CONT) rows.push_back('{0, PI_ETH, 0, 'hF});
endfunction

// =============================================================================
// Register writes
// =============================================================================
function automatic void prs_graph_writes(input prs_graph_row_t graph[$],
                                         output prs_reg_write_t writes[$]);
  writes = {};
  for (int e = 0; e < graph.size(); e++) begin
    prs_state_rule_t here;
    prs_state_rule_t next;
    int unsigned     base;
    here = prs_state_rule(graph[e].state);
    next = prs_state_rule(graph[e].next);
    base = e * PRS_ENTRY_BYTES;
    writes.push_back('{base + 'h00, graph[e].value});
    writes.push_back(
        '{base + 'h04,
        (1 << 31) | (32'(graph[e].dscp) << 9) | (32'(graph[e].port) << 8) | graph[e].state});
    writes.push_back('{base + 'h08, graph[e].mask});
    writes.push_back('{base + 'h0C, (32'(graph[e].dscp) << 9) | (32'(graph[e].port) << 8) | 'hFF});
    writes.push_back('{base + 'h10,
                     (
                     here.hclass << 28
                     ) | (
                     here.inst << 24
                     ) | (
                     next.len_off << 16
                     ) | (
                     next.key_off << 8
                     ) |
                     graph[e].next
                     });
    writes.push_back(
        '{base + 'h14,
        (here.len_scale << 20) | (here.len_shift << 16) | (here.len_mask << 8) | here.len_base});
  end

  // Clear what an earlier program left behind
  for (int e = graph.size(); e < PRS_GRAPH_ENTRIES; e++) begin
    for (int r = 0; r < 6; r++) begin
      writes.push_back('{e * PRS_ENTRY_BYTES + 4 * r, 0});
    end
  end
endfunction

function automatic void prs_cmap_writes(input prs_cmap_row_t cmap[$],
                                        output prs_reg_write_t writes[$]);
  writes = {};
  for (int c = 0; c < cmap.size(); c++) begin
    writes.push_back(
        '{PRS_REG_CMAP + 4 * c,
        (32'(cmap[c].valid) << 31) | (cmap[c].inst << 10) | (cmap[c].word << 4) | cmap[c].byte_mask
        });
  end
endfunction

function automatic void prs_default_writes(output prs_reg_write_t writes[$]);
  prs_graph_row_t  graph      [$];
  prs_cmap_row_t   cmap       [$];
  prs_reg_write_t  cmap_writes[$];
  prs_state_rule_t eth;

  prs_default_graph(graph);
  prs_default_cmap(cmap);
  prs_graph_writes(graph, writes);
  prs_cmap_writes(cmap, cmap_writes);
  writes = {writes, cmap_writes};

  eth = prs_state_rule(PS_ETH);
  writes.push_back('{PRS_REG_INIT, (eth.len_off << 16) | (eth.key_off << 8) | PS_ETH});
  writes.push_back('{PRS_REG_SHIM_PORT, PRS_DEFAULT_SHIM_PORT});
  writes.push_back('{PRS_REG_SHIM_DSCP, (PRS_DEFAULT_DSCP_MASK << 8) | PRS_DEFAULT_DSCP_VALUE});
endfunction
