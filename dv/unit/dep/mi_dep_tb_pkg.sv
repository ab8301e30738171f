// =============================================================================
// mi_dep_tb_pkg.sv : deparser testbench frames and checks
// =============================================================================

package mi_dep_tb_pkg;
  import mi_pkg::*;

  // ===========================================================================
  // Sizes and field layout
  // ===========================================================================
  localparam int MAX_FRAME = 9216;
  localparam int MIN_FRAME = 60;
  localparam int ETH_BYTES = 14;
  localparam int VLAN_BYTES = 4;
  localparam int IPV6_BYTES = 40;
  localparam int UDP_BYTES = 8;
  localparam int VXLAN_BYTES = 8;
  localparam int TEL_BLOCK = SHIM_BYTES + TEL_BYTES;
  localparam int PROTO_UDP = 17;
  localparam int PROTO_TCP = 6;

  typedef byte unsigned bytes_t[$];

  // One header the testbench placed in the frame
  typedef struct {
    hdr_class_e hclass;
    int         offset;
    int         length;
    bit         recorded;
    int         inst;
    bit         csum_valid;
  } tb_hdr_t;

  // Mix of frames for one phase
  typedef struct {
    int min_len;
    int max_len;
    int fixed_len;
    int pct_long;
    int pct_tel;
    int pct_insert;
    int pct_tunnel;
    int pct_ipv6;
    int pct_tcp;
    int pct_no_ip;
    int pct_skip;
    int pct_late;
    int pct_bad_csum;
    int pct_zero_udp;
    int pct_force_zero;
    int pct_report;
    int pct_ones_csum;
    bit quiet;
    bit zero_terms;
    int max_dirty;
    bit no_growth;
    int pct_csum_write;
    int pct_decoy;
    int pct_reuse;
  } tb_mix_t;

  function automatic tb_mix_t default_mix();
    tb_mix_t mix;
    mix.min_len        = MIN_FRAME;
    mix.max_len        = MAX_FRAME;
    mix.fixed_len      = 0;
    mix.pct_long       = 20;
    mix.pct_tel        = 75;
    mix.pct_insert     = 70;
    mix.pct_tunnel     = 25;
    mix.pct_ipv6       = 35;
    mix.pct_tcp        = 30;
    mix.pct_no_ip      = 5;
    mix.pct_skip       = 8;
    mix.pct_late       = 8;
    mix.pct_bad_csum   = 10;
    mix.pct_zero_udp   = 10;
    mix.pct_force_zero = 10;
    mix.pct_report     = 30;
    mix.pct_ones_csum  = 3;
    mix.quiet          = 1'b0;
    mix.zero_terms     = 1'b0;
    mix.max_dirty      = 10;
    mix.no_growth      = 1'b0;
    mix.pct_csum_write = 0;
    mix.pct_decoy      = 0;
    mix.pct_reuse      = 0;
    return mix;
  endfunction

  // ===========================================================================
  // Ones' complement helpers
  // ===========================================================================
  function automatic longint unsigned sum_bytes(const ref bytes_t data, input int first,
                                                input int limit);
    longint unsigned sum;
    sum = 0;
    for (int i = first; i < limit; i += 2) begin
      sum += 64'({data[i], (i + 1 < limit) ? data[i+1] : 8'h00});
    end
    return sum;
  endfunction

  function automatic logic [15:0] fold(input longint unsigned sum);
    while (sum >> 16 != 0) begin
      sum = (sum & 64'hFFFF) + (sum >> 16);
    end
    return 16'(sum);
  endfunction

  function automatic int get16(const ref bytes_t data, input int offset);
    return int'({data[offset], data[offset+1]});
  endfunction

  function automatic void put16(ref bytes_t data, input int offset, input int value);
    data[offset]   = 8'(value >> 8);
    data[offset+1] = 8'(value);
  endfunction

  function automatic void put32(ref bytes_t data, input int offset, input logic [31:0] value);
    for (int b = 0; b < 4; b++) begin
      data[offset+b] = value[31-8*b-:8];
    end
  endfunction

  // Nearest IP header in front of an L4 header, or -1
  function automatic int pseudo_ip(const ref tb_hdr_t hdrs[$], input int index);
    int found;
    found = -1;
    for (int h = 0; h < index; h++) begin
      if (hdrs[h].hclass == HC_IPV4 || hdrs[h].hclass == HC_IPV6) begin
        found = h;
      end
    end
    return found;
  endfunction

  // Sum of an L4 header, its payload to the frame end and its pseudo-header
  function automatic longint unsigned l4_sum(const ref bytes_t data, const ref tb_hdr_t hdrs[$],
                                             input int index, input int len);
    longint unsigned sum;
    int              ip;
    int              l4_len;
    tb_hdr_t         hdr;
    hdr = hdrs[index];
    ip  = pseudo_ip(hdrs, index);
    sum = sum_bytes(data, hdr.offset, len);
    if (hdr.hclass == HC_UDP) begin
      l4_len = get16(data, hdr.offset + 4);
    end else if (ip >= 0 && hdrs[ip].hclass == HC_IPV4) begin
      l4_len = get16(data, hdrs[ip].offset + 2) - 4 * int'(data[hdrs[ip].offset][3:0]);
    end else if (ip >= 0) begin
      l4_len = get16(data, hdrs[ip].offset + 4);
    end else begin
      l4_len = len - hdr.offset;
    end
    if (ip >= 0 && hdrs[ip].hclass == HC_IPV4) begin
      sum += sum_bytes(data, hdrs[ip].offset + 12, hdrs[ip].offset + 20);
    end else if (ip >= 0) begin
      sum += sum_bytes(data, hdrs[ip].offset + 8, hdrs[ip].offset + 40);
    end
    sum += (hdr.hclass == HC_UDP) ? 64'(PROTO_UDP) : 64'(PROTO_TCP);
    sum += 64'(l4_len & 32'hFFFF);
    return sum;
  endfunction

  function automatic int csum_field(input tb_hdr_t hdr);
    case (hdr.hclass)
      HC_IPV4: return hdr.offset + 10;
      HC_UDP:  return hdr.offset + 6;
      HC_TCP:  return hdr.offset + 16;
      default: return -1;
    endcase
  endfunction

  // ===========================================================================
  // Frame
  // ===========================================================================
  class tb_frame;
    bytes_t                  data;
    logic       [KEEP_W-1:0] keeps       [$];
    bit                      late_err;
    bit                      skip;
    hrf_entry_t              entry;
    tb_hdr_t                 hdrs        [$];
    int                      shim_off;
    int                      words;
    bit                      touched     [$];
    bytes_t                  expect_data;
    bit                      expect_err;
    bit                      forced_zero;

    function int len();
      return data.size();
    endfunction

    function int beats();
      return keeps.size();
    endfunction

    function bit grows();
      return (len() + 127) / 128 != (expect_data.size() + 127) / 128;
    endfunction

    // Delay line beat as the receive unit writes it
    function dl_beat_t beat(input int index);
      dl_beat_t value;
      value.data = '0;
      for (int b = 0; b < BEAT_BYTES; b++) begin
        int at;
        at = 128 * index + b;
        value.data[8*b+:8] = (at < data.size()) ? data[at] : 8'(at * 37 + index);
      end
      value.keep     = keeps[index];
      value.last     = index == keeps.size() - 1;
      value.late_err = value.last && late_err;
      return value;
    endfunction
  endclass

  // ===========================================================================
  // Frame builder
  // ===========================================================================
  function automatic void add_hdr(ref tb_hdr_t hdrs[$], input hdr_class_e hclass, input int offset,
                                  input int length, input bit recorded);
    tb_hdr_t hdr;
    hdr.hclass     = hclass;
    hdr.offset     = offset;
    hdr.length     = length;
    hdr.recorded   = recorded;
    hdr.inst       = -1;
    hdr.csum_valid = 1'b0;
    hdrs.push_back(hdr);
  endfunction

  // The reduced build has fewer instances than a tunnelled stack has
  // headers, so headers without edits give up their instance first.
  function automatic void fit_instances(ref tb_hdr_t hdrs[$]);
    int count;
    count = 0;
    foreach (hdrs[h]) count += int'(hdrs[h].recorded);
    foreach (hdrs[h]) begin
      if (count > NUM_INST && hdrs[h].recorded && hdrs[h].hclass == HC_OTHER) begin
        hdrs[h].recorded = 1'b0;
        count--;
      end
    end
  endfunction

  // Headers from the front of the frame, and the bytes the telemetry block
  // needs behind them
  function automatic int lay_out(mi_tb_pkg::mi_tb_random rng, input tb_mix_t mix, tb_frame frame,
                                 output int shim_off, output int stack_words);
    tb_hdr_t hdrs   [$];
    int      offset;
    bit      tunnel;
    bit      tel;
    int      layers;
    offset      = 0;
    shim_off    = -1;
    stack_words = 0;
    add_hdr(hdrs, HC_OTHER, offset, ETH_BYTES, rng.chance(50));
    offset += ETH_BYTES;
    repeat (rng.below(
        3
    )) begin
      add_hdr(hdrs, HC_OTHER, offset, VLAN_BYTES, rng.chance(30));
      offset += VLAN_BYTES;
    end
    if (rng.chance(mix.pct_no_ip)) begin
      fit_instances(hdrs);
      frame.hdrs = hdrs;
      return offset;
    end
    tunnel = rng.chance(mix.pct_tunnel);
    tel    = rng.chance(mix.pct_tel);
    layers = tunnel ? 2 : 1;

    // A shim that no telemetry header follows starts no block
    if (tel && rng.chance(mix.pct_decoy)) begin
      add_hdr(hdrs, HC_SHIM, offset, SHIM_BYTES, 1'b1);
      offset += SHIM_BYTES;
    end
    for (int layer = 0; layer < layers; layer++) begin
      bit outer_udp;
      outer_udp = layer + 1 < layers;
      if (rng.chance(mix.pct_ipv6)) begin
        add_hdr(hdrs, HC_IPV6, offset, IPV6_BYTES, 1'b1);
        offset += IPV6_BYTES;
      end else begin
        int ihl;
        ihl = rng.chance(70) ? 5 : 5 + rng.below(4);
        add_hdr(hdrs, HC_IPV4, offset, 4 * ihl, 1'b1);
        offset += 4 * ihl;
      end
      if (!outer_udp && rng.chance(mix.pct_tcp)) begin
        int doff;
        doff = rng.chance(60) ? 5 : 5 + rng.below(4);
        add_hdr(hdrs, HC_TCP, offset, 4 * doff, 1'b1);
        offset += 4 * doff;
      end else begin
        add_hdr(hdrs, HC_UDP, offset, UDP_BYTES, 1'b1);
        offset += UDP_BYTES;
      end
      if (outer_udp) begin
        add_hdr(hdrs, HC_OTHER, offset, VXLAN_BYTES, rng.chance(50));
        offset += VXLAN_BYTES;
        add_hdr(hdrs, HC_OTHER, offset, ETH_BYTES, rng.chance(50));
        offset += ETH_BYTES;
      end
    end
    if (tel) begin
      shim_off = offset;
      add_hdr(hdrs, HC_SHIM, offset, SHIM_BYTES, 1'b1);
      offset += SHIM_BYTES;
      add_hdr(hdrs, HC_TEL, offset, TEL_BYTES, 1'b1);
      offset += TEL_BYTES;
      stack_words = rng.below(8);
    end
    fit_instances(hdrs);
    frame.hdrs = hdrs;
    return offset;
  endfunction

  function automatic void fill_headers(mi_tb_pkg::mi_tb_random rng, tb_frame frame,
                                       input int stack_words, input tb_mix_t mix);
    bytes_t  data;
    tb_hdr_t hdrs [$];
    int      len;
    data = frame.data;
    hdrs = frame.hdrs;
    len  = data.size();
    for (int h = 0; h < hdrs.size(); h++) begin
      int      at;
      tb_hdr_t hdr;
      hdr = hdrs[h];
      at  = hdr.offset;
      case (hdr.hclass)
        HC_IPV4: begin
          data[at] = 8'h40 | 8'(hdr.length / 4);
          put16(data, at + 2, len - at);
          data[at+8] = 8'd64;
          data[at+9] = (hdrs[h+1].hclass == HC_TCP) ? 8'(PROTO_TCP) : 8'(PROTO_UDP);
          put16(data, at + 10, 0);
        end
        HC_IPV6: begin
          data[at] = 8'h60;
          put16(data, at + 4, len - at - IPV6_BYTES);
          data[at+6] = (hdrs[h+1].hclass == HC_TCP) ? 8'(PROTO_TCP) : 8'(PROTO_UDP);
        end
        HC_UDP: begin
          put16(data, at + 4, len - at);
          put16(data, at + 6, 0);
        end
        HC_TCP: begin
          data[at+12] = 8'(hdr.length / 4) << 4;
          put16(data, at + 16, 0);
        end
        HC_SHIM: begin
          put32(data, at, {4'(SHIM_TYPE_MD), 4'h0, 8'(3 + stack_words), 16'(rng.next())});
        end
        HC_TEL: begin
          put32(data, at, {
                4'(TEL_VERSION), 2'b00, 2'b00, 11'h000, 5'(rng.below(13)), 8'(1 + rng.below(255))});
        end
        default: ;
      endcase
    end

    // Checksums, innermost first, so outer sums cover the inner results
    for (int h = hdrs.size() - 1; h >= 0; h--) begin
      int field;
      field = csum_field(hdrs[h]);
      if (field < 0) begin
        continue;
      end
      if (hdrs[h].hclass == HC_IPV4) begin
        put16(data, field, int'(16'(~fold(
              sum_bytes(data, hdrs[h].offset, hdrs[h].offset + hdrs[h].length)))));
      end else begin
        logic [15:0] value;
        value = ~fold(l4_sum(data, hdrs, h, len));
        if (hdrs[h].hclass == HC_UDP && value == 16'h0000) begin
          value = 16'hFFFF;
        end
        put16(data, field, int'(value));
      end
      hdrs[h].csum_valid = 1'b1;
      if (hdrs[h].hclass == HC_UDP && rng.chance(mix.pct_zero_udp)) begin
        put16(data, field, 0);
        hdrs[h].csum_valid = 1'b0;
      end else if (rng.chance(mix.pct_bad_csum)) begin
        put16(data, field, int'(rng.below(65536)));
        hdrs[h].csum_valid = 1'b0;
      end else if (rng.chance(mix.pct_ones_csum)) begin
        put16(data, field, 32'hFFFF);
        hdrs[h].csum_valid = 1'b0;
      end
    end
    frame.data = data;
    frame.hdrs = hdrs;
  endfunction

  // Keeps of a frame, malformed ones only for frames marked so
  function automatic void make_keeps(mi_tb_pkg::mi_tb_random rng, tb_frame frame,
                                     input bit malformed);
    int len;
    int full;
    int rest;
    len  = frame.data.size();
    full = (len - 1) / 128;
    rest = len - 128 * full;
    frame.keeps.delete();
    for (int b = 0; b < full; b++) begin
      logic [KEEP_W-1:0] keep;
      keep = '1;
      if (malformed && rng.chance(20)) begin
        keep[rng.below(KEEP_W)] = 1'b0;
      end
      frame.keeps.push_back(keep);
    end
    if (malformed && rng.chance(60)) begin
      // Same count of bytes, scattered over the lanes
      logic [KEEP_W-1:0] keep;
      keep = '0;
      while (32'($countones(
          keep
      )) < rest) begin
        keep[rng.below(KEEP_W)] = 1'b1;
      end
      frame.keeps.push_back(keep);
    end else begin
      frame.keeps.push_back((KEEP_W'(1) << rest) - 1'b1);
    end
  endfunction

  // ===========================================================================
  // Header-result entry
  // ===========================================================================
  function automatic void make_entry(mi_tb_pkg::mi_tb_random rng, tb_frame frame,
                                     input tb_mix_t mix, input logic [15:0] tag);
    hrf_entry_t                entry;
    int                        len;
    int                        window_len;
    int                        recorded   [$];
    bit                        touched    [$];
    logic       [NUM_INST-1:0] used;
    len                     = frame.len();
    window_len              = (len < WIN_BYTES) ? len : WIN_BYTES;
    entry                   = '0;

    // Sideband and lengths
    entry.meta.sb.ig_port   = 16'(rng.next());
    entry.meta.sb.eg_port   = 16'(rng.next());
    entry.meta.sb.qid       = 6'(rng.next());
    entry.meta.sb.enq_depth = 21'(rng.next());
    entry.meta.sb.deq_depth = 21'(rng.next());
    entry.meta.sb.ig_ts     = 48'(rng.next());
    entry.meta.tag          = tag;
    entry.meta.bank         = 1'(rng.next());
    if (len <= WIN_BYTES) begin
      entry.meta.frame_len = LEN_W'(len);
    end else begin
      int ip;
      ip = -1;
      for (int h = frame.hdrs.size() - 1; h >= 0; h--) begin
        if (frame.hdrs[h].hclass == HC_IPV4 || frame.hdrs[h].hclass == HC_IPV6) begin
          ip = h;
        end
      end
      if (ip >= 0) begin
        entry.meta.len_from_ip = 1'b1;
        entry.meta.frame_len   = LEN_W'(len);
      end else begin
        entry.meta.len_unknown = 1'b1;
      end
    end

    // Header instances under shuffled numbers
    used = '0;
    foreach (frame.hdrs[h]) begin
      if (frame.hdrs[h].recorded) begin
        int inst;
        do begin
          inst = int'(rng.below(NUM_INST));
        end while (used[inst]);
        used[inst]                  = 1'b1;
        frame.hdrs[h].inst          = inst;
        entry.meta.hdr[inst].valid  = 1'b1;
        entry.meta.hdr[inst].hclass = frame.hdrs[h].hclass;
        entry.meta.hdr[inst].offset = WIN_OFF_W'(frame.hdrs[h].offset);
        recorded.push_back(h);
      end
    end
    // A header behind the block may be recorded in the instance of the shim
    // or of the telemetry header, and the block stays.
    if (frame.shim_off >= 0 && frame.shim_off + TEL_BLOCK < window_len && rng.chance(
            mix.pct_reuse
        )) begin
      int reused;
      reused = frame.shim_off + (rng.chance(50) ? 0 : SHIM_BYTES);
      foreach (frame.hdrs[h]) begin
        if (frame.hdrs[h].offset == reused && frame.hdrs[h].recorded &&
            (frame.hdrs[h].hclass == HC_SHIM || frame.hdrs[h].hclass == HC_TEL)) begin
          entry.meta.hdr[frame.hdrs[h].inst].hclass = HC_OTHER;
          entry.meta.hdr[frame.hdrs[h].inst].offset = WIN_OFF_W'(frame.shim_off + TEL_BLOCK);
          break;
        end
      end
    end

    entry.meta.prs.shim_found = frame.shim_off >= 0;
    if (frame.shim_off >= 0) begin
      entry.meta.shim_off = WIN_OFF_W'(frame.shim_off);
      entry.meta.shim = {
        frame.data[frame.shim_off],
        frame.data[frame.shim_off+1],
        frame.data[frame.shim_off+2],
        frame.data[frame.shim_off+3]
      };
    end

    // Containers: located words of the recorded headers, some written
    touched.delete();
    for (int i = 0; i < len; i++) begin
      touched.push_back(1'b0);
    end
    for (int c = 0; c < NUM_CONT; c++) begin
      if (rng.chance(40)) begin
        int base;
        int span;
        int offset;
        base = (recorded.size() > 0 && rng.chance(85)) ?
            frame.hdrs[recorded[rng.below(recorded.size())]].offset : 0;
        span = (window_len - base) / 4;
        if (span <= 0) begin
          continue;
        end
        offset = base + 4 * int'(rng.below(rng.chance(70) ? ((span < 12) ? span : 12) : span));
        entry.loc[c].valid = 1'b1;
        entry.loc[c].offset = WIN_OFF_W'(offset);
        entry.loc[c].byte_mask = rng.chance(70) ? 4'hF : 4'(1 + rng.below(15));
        entry.hv[c] = {
          frame.data[offset], frame.data[offset+1], frame.data[offset+2], frame.data[offset+3]
        };
        if (rng.chance(60)) begin
          entry.hv[c] ^= 32'(rng.next()) & (rng.chance(50) ? 32'h0000_00FF : 32'hFFFF_FFFF);
        end
      end
    end
    // Containers that overwrite checksum fields, whose new value is the
    // starting point of the incremental update
    foreach (frame.hdrs[h]) begin
      int         at;
      int         c;
      logic [3:0] mask;
      if (mix.pct_csum_write == 0 || !rng.chance(mix.pct_csum_write)) begin
        continue;
      end
      case (frame.hdrs[h].hclass)
        HC_IPV4: begin
          at   = frame.hdrs[h].offset + 8;
          mask = 4'b0011;
        end
        HC_UDP: begin
          at   = frame.hdrs[h].offset + 4;
          mask = 4'b0011;
        end
        HC_TCP: begin
          at   = frame.hdrs[h].offset + 16;
          mask = 4'b1100;
        end
        default: continue;
      endcase
      if (at + 4 > window_len) begin
        continue;
      end
      c                      = int'(rng.below(NUM_CONT));
      entry.loc[c].valid     = 1'b1;
      entry.loc[c].offset    = WIN_OFF_W'(at);
      entry.loc[c].byte_mask = mask;
      entry.hv[c]            = 32'(rng.next());
      entry.dirty[c]         = 1'b1;
      for (int b = 0; b < 4; b++) begin
        if (mask[3-b]) begin
          touched[at+b] = 1'b1;
        end
      end
    end

    // Words of 0xFFFF written to zero add only zero terms to every sum
    if (mix.zero_terms) begin
      int payload;
      payload = 0;
      foreach (frame.hdrs[h]) begin
        if (frame.hdrs[h].offset + frame.hdrs[h].length > payload) begin
          payload = frame.hdrs[h].offset + frame.hdrs[h].length;
        end
      end
      for (int c = 0; c < NUM_CONT; c++) begin
        entry.loc[c].valid = 1'b0;
      end
      foreach (frame.hdrs[h]) begin
        if (frame.hdrs[h].hclass == HC_UDP || frame.hdrs[h].hclass == HC_TCP) begin
          frame.hdrs[h].csum_valid = 1'b0;
        end
      end
      repeat (rng.below(
          4
      )) begin
        int c;
        int offset;
        if (payload + 4 > window_len) begin
          break;
        end
        c      = int'(rng.below(NUM_CONT));
        offset = payload + 2 * int'(rng.below((window_len - payload - 4) / 2 + 1));
        for (int b = 0; b < 4; b++) begin
          frame.data[offset+b] = 8'hFF;
        end
        entry.loc[c].valid     = 1'b1;
        entry.loc[c].offset    = WIN_OFF_W'(offset);
        entry.loc[c].byte_mask = 4'hF;
        entry.hv[c]            = '0;
        entry.dirty[c]         = 1'b1;
      end
    end

    for (int d = 0; d < (mix.zero_terms ? 0 : mix.max_dirty); d++) begin
      int c;
      c = int'(rng.below(NUM_CONT));
      entry.dirty[c] = 1'b1;
      if (entry.loc[c].valid) begin
        cont_loc_t loc;
        int        at;
        loc = entry.loc[c];
        for (int b = 0; b < 4; b++) begin
          at = int'(loc.offset) + b;
          if (loc.byte_mask[3-b]) begin
            touched[at] = 1'b1;
          end
        end
      end
    end

    frame.touched = touched;

    // Telemetry result
    frame.words   = 0;
    if (frame.shim_off >= 0 && !mix.quiet) begin
      entry.tel.tel_edit = rng.chance(85);
      entry.tel.shim_new = entry.meta.shim;
      entry.tel.tel0_new = 32'(rng.next());
      if (rng.chance(mix.pct_insert)) begin
        int most;
        most = 12;
        if (mix.no_growth) begin
          most = (128 - len) / 4;
          most = (most > 12) ? 12 : most;
          most = (most < 0) ? 0 : most;
        end
        entry.tel.insert          = 1'b1;
        entry.tel.words           = 4'(rng.below(most + 1));
        frame.words               = int'(entry.tel.words);
        entry.tel.shim_new[23:16] = entry.meta.shim[23:16] + 8'(frame.words);
      end
    end
    for (int w = 0; w < MD_MAX_WORDS; w++) begin
      entry.tel.md[w] = rng.chance(10) ? 32'h0 : 32'(rng.next());
    end
    entry.tel.md_words  = 4'(rng.below(MD_MAX_WORDS + 1));
    entry.tel.report    = rng.chance(mix.pct_report);
    entry.tel.reasons   = RSN_W'(rng.next()) & RSN_W'(8'h7F);
    entry.tel.collector = 2'(rng.next());
    frame.entry = entry;
  endfunction

  // Marks a frame as skipped for one of the reasons the parser or the
  // receive unit gives, dropping what such a frame never carries
  function automatic void make_skipped(tb_frame frame, input int reason);
    frame.skip = 1'b1;
    case (reason)
      0:       frame.entry.meta.rx.sb_err = 1'b1;
      1:       frame.entry.meta.rx.runt = 1'b1;
      2:       frame.entry.meta.rx.bad_keep = 1'b1;
      3:       frame.entry.meta.rx.giant = 1'b1;
      4:       frame.entry.meta.prs.truncated = 1'b1;
      default: frame.entry.meta.prs.parse_err = 1'b1;
    endcase
    frame.entry.tel.report = 1'b0;
    frame.words            = 0;
  endfunction

endpackage
