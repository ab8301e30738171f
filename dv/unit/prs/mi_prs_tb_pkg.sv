// =============================================================================
// mi_prs_tb_pkg.sv : parser reference, bank shadow and frame builder
// =============================================================================

package mi_prs_tb_pkg;

  import mi_pkg::*;
  import mi_tb_pkg::*;

  `include "mi_prs_default_program.svh"

  localparam int unsigned WINDOW = 256;
  localparam int unsigned NO_END = 32'h7FFF_FFFF;
  localparam int unsigned LEN_LIMIT = (1 << LEN_W) - 1;
  localparam int unsigned GRAPH_WORDS = 6;

  // Bits that read back from each entry register, KEY to LEN
  localparam bit [31:0] GRAPH_BITS[GRAPH_WORDS] = '{
      32'hFFFF_FFFF,
      32'h8000_03FF,
      32'hFFFF_FFFF,
      32'h0000_03FF,
      32'h70FF_FFFF | ((NUM_INST - 1) << 24),
      32'h0077_FFFF
  };
  localparam bit [31:0] CMAP_BITS = 32'h8000_03FF | ((NUM_INST - 1) << 10);
  localparam bit [31:0] INIT_BITS = 32'h00FF_FFFF;
  localparam bit [31:0] PORT_BITS = 32'h0000_FFFF;
  localparam bit [31:0] DSCP_BITS = 32'h0000_3F3F;

  // ===========================================================================
  // Parse bank as software wrote it
  // ===========================================================================
  typedef struct {
    bit [31:0] graph[PG_ENTRIES][GRAPH_WORDS];
    bit [31:0] cmap[NUM_CONT];
    bit [31:0] init;
    bit [31:0] shim_port;
    bit [31:0] shim_dscp;
  } tb_bank_t;

  function automatic void bank_clear(ref tb_bank_t bank);
    for (int e = 0; e < PG_ENTRIES; e++) begin
      for (int r = 0; r < GRAPH_WORDS; r++) begin
        bank.graph[e][r] = '0;
      end
    end
    for (int c = 0; c < NUM_CONT; c++) begin
      bank.cmap[c] = '0;
    end
    bank.init      = '0;
    bank.shim_port = '0;
    bank.shim_dscp = '0;
  endfunction

  // Offsets within one bank that answer the register bus
  function automatic bit bank_mapped(input int unsigned offset);
    if (offset < PG_ENTRIES * PRS_ENTRY_BYTES) return 1'b1;
    if (offset >= PRS_REG_CMAP && offset < PRS_REG_CMAP + 4 * NUM_CONT) return 1'b1;
    return offset == PRS_REG_INIT || offset == PRS_REG_SHIM_PORT || offset == PRS_REG_SHIM_DSCP;
  endfunction

  function automatic void bank_write(ref tb_bank_t bank, input int unsigned offset,
                                     input bit [31:0] data);
    int unsigned word;
    if (offset < PG_ENTRIES * PRS_ENTRY_BYTES) begin
      word = (offset % PRS_ENTRY_BYTES) / 4;
      if (word < GRAPH_WORDS) begin
        bank.graph[offset/PRS_ENTRY_BYTES][word] = data & GRAPH_BITS[word];
      end
    end else if (offset >= PRS_REG_CMAP && offset < PRS_REG_CMAP + 4 * NUM_CONT) begin
      bank.cmap[(offset-PRS_REG_CMAP)/4] = data & CMAP_BITS;
    end else if (offset == PRS_REG_INIT) begin
      bank.init = data & INIT_BITS;
    end else if (offset == PRS_REG_SHIM_PORT) begin
      bank.shim_port = data & PORT_BITS;
    end else if (offset == PRS_REG_SHIM_DSCP) begin
      bank.shim_dscp = data & DSCP_BITS;
    end
  endfunction

  function automatic bit [31:0] bank_read(ref tb_bank_t bank, input int unsigned offset);
    int unsigned word;
    if (offset < PG_ENTRIES * PRS_ENTRY_BYTES) begin
      word = (offset % PRS_ENTRY_BYTES) / 4;
      return (word < GRAPH_WORDS) ? bank.graph[offset/PRS_ENTRY_BYTES][word] : '0;
    end
    if (offset >= PRS_REG_CMAP && offset < PRS_REG_CMAP + 4 * NUM_CONT) begin
      return bank.cmap[(offset-PRS_REG_CMAP)/4];
    end
    if (offset == PRS_REG_INIT) return bank.init;
    if (offset == PRS_REG_SHIM_PORT) return bank.shim_port;
    if (offset == PRS_REG_SHIM_DSCP) return bank.shim_dscp;
    return '0;
  endfunction

  // ===========================================================================
  // Reference parser
  // ===========================================================================
  typedef struct {
    bit [7:0]    bytes[WINDOW];
    int unsigned end_len;
  } tb_view_t;

  typedef struct {
    int unsigned steps;
    int unsigned headers;
  } tb_walk_info_t;

  function automatic bit [7:0] view_byte(ref tb_view_t view, input int unsigned index);
    return (index < WINDOW && index < view.end_len) ? view.bytes[index] : 8'h00;
  endfunction

  function automatic bit [31:0] view_word(ref tb_view_t view, input int unsigned index);
    return {
      view_byte(view, index),
      view_byte(view, index + 1),
      view_byte(view, index + 2),
      view_byte(view, index + 3)
    };
  endfunction

  // Walks the spec rules over one frame slot with the given bank. The
  // container locations come back beside the slot, as mi_prs hands them on.
  function automatic hp_slot_t ref_parse(ref tb_bank_t bank, input rx_slot_t slot,
                                         input bit bank_id, output tb_walk_info_t info,
                                         output hp_side_t side);
    hp_slot_t          out;
    tb_view_t          view;
    int unsigned       state;
    int unsigned       offset;
    int unsigned       key_off;
    int unsigned       len_off;
    bit                dscp_valid;
    bit          [5:0] dscp;
    bit                ip_found;
    bit                ip_v6;
    int unsigned       ip_offset;
    int unsigned       rec_class  [$];
    int unsigned       rec_offset [$];

    out           = '0;
    side          = '0;
    side.tag      = slot.tag;
    out.kind      = SLOT_FRAME;
    out.meta.sb   = slot.sb;
    out.meta.rx   = slot.rx;
    out.meta.bank = bank_id;
    out.meta.tag  = slot.tag;
    info.steps    = 0;
    info.headers  = 0;
    view.end_len  = slot.len_final ? int'(slot.rx_len) : NO_END;
    for (int i = 0; i < WINDOW; i++) begin
      view.bytes[i] = slot.window[i*8+:8];
    end
    dscp_valid = 0;
    dscp       = '0;
    ip_found   = 0;
    ip_v6      = 0;
    ip_offset  = 0;

    // -------------------------------------------------------------------------
    // Walk
    // -------------------------------------------------------------------------
    state      = 32'(bank.init[7:0]);
    key_off    = 32'(bank.init[15:8]);
    len_off    = 32'(bank.init[23:16]);
    offset     = 0;
    if (slot.rx == '0) begin
      for (int step = 0;; step++) begin
        bit          [31:0] lookahead;
        bit          [ 7:0] len_byte;
        bit                 port_flag;
        bit                 dscp_flag;
        int                 winner;
        bit          [31:0] next_word;
        bit          [31:0] len_word;
        int unsigned        hdr_len;
        int unsigned        hclass;
        int unsigned        inst;

        if (state == 0) begin
          out.meta.prs.final_state = 0;
          break;
        end
        out.meta.prs.final_state = 8'(state);
        if (step == PRS_STEPS) begin
          out.meta.prs.parse_err = 1;
          break;
        end
        info.steps++;
        if (offset >= view.end_len) begin
          out.meta.prs.truncated = 1;
          break;
        end
        if (offset >= WINDOW) begin
          out.meta.prs.parse_err = 1;
          break;
        end

        lookahead = view_word(view, offset + key_off);
        len_byte = view_byte(view, offset + len_off);
        port_flag = (lookahead[15:0] == bank.shim_port[15:0]);
        dscp_flag = dscp_valid && (((dscp ^ bank.shim_dscp[5:0]) & bank.shim_dscp[13:8]) == 0);

        winner = -1;
        for (int e = 0; e < PG_ENTRIES; e++) begin
          bit [31:0] keyx;
          bit [31:0] maskx;
          keyx  = bank.graph[e][1];
          maskx = bank.graph[e][3];
          if (keyx[31] && ((lookahead ^ bank.graph[e][0]) & bank.graph[e][2]) == 0 &&
              ((8'(state) ^ keyx[7:0]) & maskx[7:0]) == 0 &&
              ((port_flag ^ keyx[8]) & maskx[8]) == 0 && ((dscp_flag ^ keyx[9]) & maskx[9]) == 0) begin
            winner = e;
            break;
          end
        end
        if (winner < 0) break;

        next_word = bank.graph[winner][4];
        len_word = bank.graph[winner][5];
        hdr_len   = 32'(len_word[7:0]) + ((32'(len_byte & len_word[15:8]) >> len_word[18:16]) << len_word[22:20]);
        if (offset + hdr_len > view.end_len) begin
          out.meta.prs.truncated = 1;
          break;
        end
        if (offset + hdr_len > WINDOW || hdr_len % 2 != 0) begin
          out.meta.prs.parse_err = 1;
          break;
        end

        // Record the header
        hclass = 32'(next_word[30:28]);
        inst = 32'(next_word[27:24]);
        out.meta.hdr[inst].valid = 1;
        out.meta.hdr[inst].hclass = hdr_class_e'(hclass);
        out.meta.hdr[inst].offset = 8'(offset);
        info.headers++;
        if (hclass == 32'(HC_IPV4) || hclass == 32'(HC_IPV6)) begin
          bit [7:0] first;
          bit [7:0] second;
          first      = view_byte(view, offset);
          second     = view_byte(view, offset + 1);
          dscp_valid = 1;
          dscp       = (hclass == 32'(HC_IPV4)) ? second[7:2] : {first[3:0], second[7:6]};
          if (!ip_found) begin
            ip_found  = 1;
            ip_v6     = (hclass == 32'(HC_IPV6));
            ip_offset = offset;
          end
        end
        rec_class.push_back(hclass);
        rec_offset.push_back(offset);

        state   = 32'(next_word[7:0]);
        key_off = 32'(next_word[15:8]);
        len_off = 32'(next_word[23:16]);
        offset += hdr_len;
      end
    end

    // -------------------------------------------------------------------------
    // Containers
    // -------------------------------------------------------------------------
    for (int c = 0; c < NUM_CONT; c++) begin
      bit [31:0] map;
      int unsigned inst;
      int unsigned addr;
      map  = bank.cmap[c];
      inst = 32'(map[13:10]);
      addr = 32'(out.meta.hdr[inst].offset) + 4 * 32'(map[9:4]);
      if (map[31] && out.meta.hdr[inst].valid && addr + 4 <= WINDOW && addr + 4 <= view.end_len) begin
        for (int k = 0; k < 4; k++) begin
          if (map[3-k]) begin
            out.body.hv[c][(3-k)*8+:8] = view_byte(view, addr + k);
          end
        end
        side.loc[c].valid     = 1;
        side.loc[c].offset    = 8'(addr);
        side.loc[c].byte_mask = map[3:0];
      end
    end

    // -------------------------------------------------------------------------
    // Telemetry block and header-path length
    // -------------------------------------------------------------------------
    // The first recorded shim whose next recorded header is a telemetry
    // header 4 bytes behind it, whatever was recorded later
    for (int r = 0; r + 1 < rec_class.size(); r++) begin
      if (rec_class[r] == 32'(HC_SHIM) && rec_class[r+1] == 32'(HC_TEL) &&
          rec_offset[r+1] == rec_offset[r] + SHIM_BYTES) begin
        out.meta.prs.shim_found = 1;
        out.meta.shim_off       = WIN_OFF_W'(rec_offset[r]);
        out.meta.shim           = view_word(view, rec_offset[r]);
        out.meta.tel0           = view_word(view, rec_offset[r] + SHIM_BYTES);
        out.meta.tel1           = view_word(view, rec_offset[r] + SHIM_BYTES + 4);
        break;
      end
    end

    if (slot.len_final) begin
      out.meta.frame_len = slot.rx_len;
    end else if (ip_found) begin
      int unsigned length;
      if (ip_v6) begin
        length = ip_offset + 40 +
            32'({view_byte(view, ip_offset + 4), view_byte(view, ip_offset + 5)});
      end else begin
        length = ip_offset + 32'({view_byte(view, ip_offset + 2), view_byte(view, ip_offset + 3)});
      end
      out.meta.frame_len   = LEN_W'((length > LEN_LIMIT) ? LEN_LIMIT : length);
      out.meta.len_from_ip = 1;
    end else begin
      out.meta.len_unknown = 1;
    end
    return out;
  endfunction

  // ===========================================================================
  // Frame builder
  // ===========================================================================
  class tb_frame;
    bit          [7:0] data   [$];
    int unsigned       starts [$];
    int unsigned       ip_off [$];
    bit                ip_v6  [$];
    int unsigned       udp_off[$];
    mi_tb_random       rng;

    function new(input mi_tb_random source);
      rng = source;
    endfunction

    function void put8(input int unsigned value);
      data.push_back(8'(value));
    endfunction

    function void put16(input int unsigned value);
      put8(value >> 8);
      put8(value);
    endfunction

    function void put32(input int unsigned value);
      put16(value >> 16);
      put16(value);
    endfunction

    function void fill(input int unsigned count);
      repeat (count) put8(rng.below(256));
    endfunction

    function void mark();
      starts.push_back(data.size());
    endfunction

    function void eth(input int unsigned ether_type);
      mark();
      fill(12);
      put16(ether_type);
    endfunction

    function void vlan(input int unsigned ether_type);
      mark();
      put16(rng.below(65536));
      put16(ether_type);
    endfunction

    function void ipv4(input int unsigned ihl, input int unsigned dscp, input int unsigned proto);
      mark();
      ip_off.push_back(data.size());
      ip_v6.push_back(0);
      put8('h40 | (ihl & 'hF));
      put8((dscp << 2) | rng.below(4));
      put16(0);
      put16(rng.below(65536));
      put16('h4000);
      put8(64);
      put8(proto);
      put16(rng.below(65536));
      fill(8);
      if (ihl > 5) fill((ihl - 5) * 4);
    endfunction

    function void ipv6(input int unsigned dscp, input int unsigned next_header);
      int unsigned tclass;
      mark();
      ip_off.push_back(data.size());
      ip_v6.push_back(1);
      tclass = (dscp << 2) | rng.below(4);
      put8('h60 | (tclass >> 4));
      put8(((tclass & 'hF) << 4) | rng.below(16));
      put16(rng.below(65536));
      put16(0);
      put8(next_header);
      put8(64);
      fill(32);
    endfunction

    function void ext(input int unsigned next_header, input int unsigned ext_len);
      mark();
      put8(next_header);
      put8(ext_len);
      fill(6 + 8 * ext_len);
    endfunction

    function void udp(input int unsigned dst_port);
      mark();
      udp_off.push_back(data.size());
      put16(rng.below(65536));
      put16(dst_port);
      put16(0);
      put16(rng.below(65536));
    endfunction

    function void tcp(input int unsigned data_off);
      mark();
      put16(rng.below(65536));
      put16(rng.below(65536));
      fill(8);
      put8(data_off << 4);
      put8(rng.below(256));
      fill(6);
      if (data_off > 5) fill((data_off - 5) * 4);
    endfunction

    function void vxlan();
      mark();
      put32('h0800_0000);
      put32(rng.below(1 << 24) << 8);
    endfunction

    function void geneve(input int unsigned opt_words, input int unsigned proto);
      mark();
      put8(opt_words & 'h3F);
      put8(0);
      put16(proto);
      fill(4);
      fill(opt_words * 4);
    endfunction

    function void shim(input int unsigned shim_type, input int unsigned words,
                       input int unsigned next);
      mark();
      put8(shim_type << 4);
      put8(words);
      put16(next);
    endfunction

    function void tel(input int unsigned hop_ml, input int unsigned rhc, input int unsigned bitmap,
                      input int unsigned stack_words);
      mark();
      put32((1 << 28) | ((hop_ml & 'h1F) << 8) | (rhc & 'hFF));
      put32((bitmap << 16) | rng.below(65536));
      fill(stack_words * 4);
    endfunction

    // Lengths follow the full frame, also when the frame is cut short.
    function void finish(input int unsigned total);
      while (data.size() < WINDOW + 8) put8(rng.below(256));
      for (int i = 0; i < ip_off.size(); i++) begin
        int unsigned value;
        int unsigned at;
        value = ip_v6[i] ? total - ip_off[i] - 40 : total - ip_off[i];
        at    = ip_v6[i] ? ip_off[i] + 4 : ip_off[i] + 2;
        data[at]   = 8'(value >> 8);
        data[at+1] = 8'(value);
      end
      for (int i = 0; i < udp_off.size(); i++) begin
        data[udp_off[i]+4] = 8'((total - udp_off[i]) >> 8);
        data[udp_off[i]+5] = 8'(total - udp_off[i]);
      end
    endfunction

    function int unsigned header_bytes();
      return data.size();
    endfunction
  endclass

  // Frame slot with the received length rules of mi_rx
  function automatic rx_slot_t frame_slot(input tb_frame frame, input int unsigned total,
                                          input rx_flags_t rx, input bit [15:0] tag);
    rx_slot_t slot;
    slot           = '0;
    slot.kind      = SLOT_FRAME;
    slot.len_final = (total <= WINDOW);
    slot.rx_len    = LEN_W'(slot.len_final ? total : WINDOW);
    slot.win_bytes = (total < WINDOW) ? 9'(total) : 9'(WINDOW);
    slot.rx        = rx;
    slot.tag       = tag;
    slot.sb        = $bits(sideband_t)'(frame.rng.bits($bits(sideband_t)));
    for (int i = 0; i < WINDOW; i++) begin
      slot.window[i*8+:8] = (i < frame.data.size()) ? frame.data[i] : 8'(frame.rng.below(256));
    end
    return slot;
  endfunction

endpackage
