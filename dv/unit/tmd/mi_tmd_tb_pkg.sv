// =============================================================================
// mi_tmd_tb_pkg.sv : reference model and stimulus for the telemetry unit
// =============================================================================

package mi_tmd_tb_pkg;
  import mi_pkg::*;

  localparam int EXP_DEPTH = 16;
  localparam int SLOT_BITS = $bits(hp_slot_t);
  localparam longint unsigned TS_MASK = (64'd1 << TS_W) - 1;
  localparam longint unsigned LAT_MAX = 64'hFFFF_FFFF;
  localparam int DEPTH_MAX = 1 << 20;
  localparam int UTIL_INTERVAL_RESET = 32'h1_0000;
  localparam int MTU_DEFAULT = 9216;
  localparam int MAX_PRINTED = 30;

  // Register addresses
  localparam logic [15:0] A_NODE_ID = 16'h0400;
  localparam logic [15:0] A_QAVG_K = 16'h0404;
  localparam logic [15:0] A_UTIL_K = 16'h0408;
  localparam logic [15:0] A_UTIL_INTERVAL = 16'h040C;
  localparam logic [15:0] A_USER_CONT = 16'h0410;
  localparam logic [15:0] A_REPORT_BITMAP = 16'h0414;
  localparam logic [15:0] A_SINK_PORTS = 16'h0418;
  localparam logic [15:0] A_MTU0 = 16'h0420;

  // Telemetry header word 0
  localparam int TEL_E_BIT = 25;
  localparam int TEL_M_BIT = 24;

  // ===========================================================================
  // Helpers from the telemetry formats
  // ===========================================================================
  function automatic int bitmap_words(input logic [15:0] bitmap);
    int words;
    words = 0;
    for (int b = 6; b < 16; b++) begin
      if (bitmap[b]) begin
        words += (b == 11 || b == 10) ? 2 : 1;
      end
    end
    return words;
  endfunction

  function automatic longint average_step(input longint average, input longint sample, input int k);
    longint difference;
    difference = (sample << 8) - average;
    return average + (difference >>> k);
  endfunction

  function automatic longint unsigned time_difference(input logic [TIME_W-1:0] egress,
                                                      input logic [TS_W-1:0] ig_ts);
    return (longint'(egress) - longint'(ig_ts)) & TS_MASK;
  endfunction

  function automatic logic [31:0] hop_latency(input logic [TIME_W-1:0] egress,
                                              input logic [TS_W-1:0] ig_ts);
    longint unsigned difference;
    difference = time_difference(egress, ig_ts);
    return (difference > LAT_MAX) ? 32'hFFFF_FFFF : difference[31:0];
  endfunction

  function automatic bit is_skipped(input hp_slot_t slot);
    return slot.meta.rx != '0 || slot.meta.prs.truncated || slot.meta.prs.parse_err;
  endfunction

  function automatic bit is_eligible(input hp_slot_t slot);
    return slot.kind == SLOT_FRAME && !is_skipped(slot) && slot.meta.prs.shim_found &&
        slot.meta.shim[31:28] == 4'd1 && slot.meta.tel0[31:28] == 4'd1 && !slot.ctrl.ins_disable;
  endfunction

  function automatic int exp_index(input longint at);
    return int'(at % longint'(EXP_DEPTH));
  endfunction

  // ===========================================================================
  // Registers as software sees them
  // ===========================================================================
  class tmd_cfg;
    logic [31:0] node_id;
    int          qavg_k;
    int          util_k;
    int          util_interval;
    int          user_cont;
    logic [15:0] report_bitmap;
    logic [ 7:0] sink_ports;
    int          mtu           [NUM_LPORTS];

    function new();
      reset();
    endfunction

    function void reset();
      node_id = '0;
      qavg_k = 0;
      util_k = 0;
      util_interval = UTIL_INTERVAL_RESET;
      user_cont = 63;
      report_bitmap = '0;
      sink_ports = '0;
      for (int p = 0; p < NUM_LPORTS; p++) begin
        mtu[p] = MTU_DEFAULT;
      end
    endfunction

    static function bit is_mtu(input logic [15:0] addr);
      return addr >= A_MTU0 && addr < A_MTU0 + 16'h20 && addr[1:0] == 2'b00;
    endfunction

    function bit write(input logic [15:0] addr, input logic [31:0] data);
      case (addr)
        A_NODE_ID:       node_id = data;
        A_QAVG_K:        qavg_k = int'(data[3:0]);
        A_UTIL_K:        util_k = int'(data[3:0]);
        A_UTIL_INTERVAL: util_interval = int'(data[23:0]);
        A_USER_CONT:     user_cont = int'(data[5:0]);
        A_REPORT_BITMAP: report_bitmap = data[15:0];
        A_SINK_PORTS:    sink_ports = data[7:0];
        default: begin
          if (!is_mtu(addr)) begin
            return 1'b0;
          end
          mtu[addr[4:2]] = int'(data[13:0]);
        end
      endcase
      return 1'b1;
    endfunction

    function bit read(input logic [15:0] addr, output logic [31:0] data);
      data = '0;
      case (addr)
        A_NODE_ID:       data = node_id;
        A_QAVG_K:        data = 32'(qavg_k);
        A_UTIL_K:        data = 32'(util_k);
        A_UTIL_INTERVAL: data = 32'(util_interval);
        A_USER_CONT:     data = 32'(user_cont);
        A_REPORT_BITMAP: data = 32'(report_bitmap);
        A_SINK_PORTS:    data = 32'(sink_ports);
        default: begin
          if (!is_mtu(addr)) begin
            return 1'b0;
          end
          data = 32'(mtu[addr[4:2]]);
        end
      endcase
      return 1'b1;
    endfunction
  endclass

  typedef struct {
    longint      effective;
    logic [15:0] addr;
    logic [31:0] data;
  } tmd_write_t;

  // ===========================================================================
  // Reference model and checker
  // ===========================================================================
  // The model runs once per cycle with that cycle's inputs and records what
  // each output must show in later cycles.
  class tmd_ref;
    tmd_cfg        cfg_eff;
    tmd_cfg        cfg_po;
    tmd_write_t    pending_writes   [         $];
    longint        qavg             [NUM_QUEUES];
    longint        util             [NUM_LPORTS];
    longint        count            [NUM_LPORTS];
    longint        interval_pos;
    longint        interval_len;
    longint        cycle;

    bit            exp_valid        [ EXP_DEPTH];
    bit            exp_kind_only    [ EXP_DEPTH];
    hp_slot_t      exp_slot         [ EXP_DEPTH];
    tel_result_t   exp_tel          [ EXP_DEPTH];
    frame_events_t exp_events       [ EXP_DEPTH];
    bit            exp_rsp_valid    [ EXP_DEPTH];
    rb_rsp_t       exp_rsp          [ EXP_DEPTH];

    int            errors;
    int            frames;
    int            n_inserted;
    int            n_hop;
    int            n_mtu;
    int            n_mismatch;
    int            n_skipped;
    int            n_latency_sat;
    int            n_wrap;
    int            n_same_queue_b2b;
    int            n_util_updates;
    int            n_util_nonzero;
    int            n_util_read;
    int            n_reg_reads;
    int            n_mtu_exact;
    int            n_mtu_plus_one;
    int            n_len_unknown;
    int            n_shim_overflow;
    int            n_no_words;
    int            n_twelve_words;
    int            n_sink;
    int            n_sink_err;
    int            n_sink_at_length;
    int            n_sink_past_length;
    int            n_sink_short;
    int            n_sink_unknown;
    int            last_qid;
    longint        last_qid_cycle;

    function new();
      cfg_eff = new();
      cfg_po  = new();
      cycle   = 0;
      errors  = 0;
      for (int i = 0; i < EXP_DEPTH; i++) begin
        exp_valid[i] = 1'b0;
        exp_rsp_valid[i] = 1'b0;
      end
      reset_state();
    endfunction

    function void error(input string text);
      errors++;
      if (errors <= MAX_PRINTED) begin
        $display("ERROR cycle %0d: %s", cycle, text);
      end
    endfunction

    function void reset_state();
      cfg_eff.reset();
      cfg_po.reset();
      pending_writes.delete();
      for (int q = 0; q < NUM_QUEUES; q++) begin
        qavg[q] = 0;
      end
      for (int p = 0; p < NUM_LPORTS; p++) begin
        util[p]  = 0;
        count[p] = 0;
      end
      interval_pos = 0;
      interval_len = longint'(UTIL_INTERVAL_RESET);
      last_qid = -1;
    endfunction

    // -------------------------------------------------------------------------
    // One frame
    // -------------------------------------------------------------------------
    function void model_frame(input hp_slot_t slot, input logic [TIME_W-1:0] egress,
                              output tel_result_t tel, output frame_events_t ev);
      logic   [15:0] bitmap;
      logic   [31:0] words     [$];
      longint        util_word;
      int            n;
      int            port;
      int            qid;
      bit            eligible;
      logic   [ 7:0] rhc;
      int            shim_len;
      int            grown;
      int            block_end;

      tel = '0;
      ev = '0;
      eligible = is_eligible(slot);
      port = int'(slot.meta.sb.eg_port[2:0]);
      qid = int'(slot.meta.sb.qid);

      // Queue average in arrival order
      if (!is_skipped(slot)) begin
        qavg[qid] = average_step(qavg[qid], longint'(slot.meta.sb.deq_depth), cfg_eff.qavg_k);
        n_same_queue_b2b += int'(last_qid == qid && last_qid_cycle == cycle - 1);
        last_qid = qid;
        last_qid_cycle = cycle;
      end

      // Port average, bits 39:8 saturated
      util_word = util[port] >>> 8;
      if (util_word > longint'(LAT_MAX)) begin
        util_word = longint'(LAT_MAX);
      end

      // Words in wire order
      bitmap = eligible ? slot.meta.tel1[31:16] : cfg_eff.report_bitmap;
      if (bitmap[15]) words.push_back(cfg_eff.node_id);
      if (bitmap[14]) words.push_back({slot.meta.sb.ig_port, slot.meta.sb.eg_port});
      if (bitmap[13]) words.push_back(hop_latency(egress, slot.meta.sb.ig_ts));
      if (bitmap[12]) words.push_back({2'b00, slot.meta.sb.qid, 3'b000, slot.meta.sb.deq_depth});
      if (bitmap[11]) begin
        words.push_back({16'h0, slot.meta.sb.ig_ts[47:32]});
        words.push_back(slot.meta.sb.ig_ts[31:0]);
      end
      if (bitmap[10]) begin
        words.push_back({16'h0, egress[47:32]});
        words.push_back(egress[31:0]);
      end
      if (bitmap[9]) words.push_back(32'(qavg[qid]));
      if (bitmap[8]) words.push_back(32'(util_word));
      if (bitmap[7]) words.push_back({11'h0, slot.meta.sb.enq_depth});
      if (bitmap[6]) begin
        words.push_back((cfg_eff.user_cont < NUM_CONT) ? slot.body.hv[cfg_eff.user_cont] : 32'h0);
      end
      for (int i = 0; i < words.size(); i++) begin
        tel.md[i] = words[i];
      end
      tel.md_words = MD_CNT_W'(words.size());
      n_util_read += int'(bitmap[8] && util_word != 0);

      // Insertion decision, first case that applies
      tel.shim_new = slot.meta.shim;
      tel.tel0_new = slot.meta.tel0;
      // Sink decision: fields unchanged, none of the transit counters
      if (eligible && slot.ctrl.sink) begin
        shim_len  = int'(slot.meta.shim[23:16]);
        block_end = int'(slot.meta.shim_off) + 4 * shim_len;
        if (shim_len >= 3 && !slot.meta.len_unknown && block_end <= int'(slot.meta.frame_len)) begin
          tel.sink = 1'b1;
          n_sink++;
          n_sink_at_length += int'(block_end == int'(slot.meta.frame_len));
        end else begin
          tel.sink_err = 1'b1;
          n_sink_err++;
          n_sink_short += int'(shim_len < 3 && !slot.meta.len_unknown &&
                               block_end <= int'(slot.meta.frame_len));
          n_sink_unknown += int'(shim_len >= 3 && slot.meta.len_unknown);
          n_sink_past_length += int'(shim_len >= 3 && !slot.meta.len_unknown &&
                                     block_end == int'(slot.meta.frame_len) + 1);
        end
      end else if (eligible) begin
        n        = bitmap_words(slot.meta.tel1[31:16]);
        rhc      = slot.meta.tel0[7:0];
        shim_len = int'(slot.meta.shim[23:16]);
        grown    = int'(slot.meta.frame_len) + 4 * n;
        if (int'(slot.meta.tel0[12:8]) != n) begin
          ev.tel_mismatch = 1'b1;
          n_mismatch++;
        end else if (rhc == 0) begin
          tel.tel0_new[TEL_E_BIT] = 1'b1;
          tel.tel_edit = 1'b1;
          ev.hop_exceeded = 1'b1;
          n_hop++;
        end else if (slot.meta.len_unknown || grown > cfg_eff.mtu[port] ||
                     shim_len + n > 255) begin
          tel.tel0_new[TEL_M_BIT] = 1'b1;
          tel.tel_edit = 1'b1;
          ev.mtu_exceeded = 1'b1;
          n_mtu++;
          n_len_unknown += int'(slot.meta.len_unknown);
          n_mtu_plus_one += int'(grown == cfg_eff.mtu[port] + 1);
          n_shim_overflow += int'(shim_len + n == 256);
        end else begin
          tel.insert = 1'b1;
          tel.words = MD_CNT_W'(n);
          tel.tel_edit = 1'b1;
          tel.tel0_new[7:0] = rhc - 8'd1;
          tel.shim_new[23:16] = 8'(shim_len + n);
          ev.inserted = 1'b1;
          n_inserted++;
          n_mtu_exact += int'(grown == cfg_eff.mtu[port]);
          n_no_words += int'(n == 0);
          n_twelve_words += int'(n == MD_MAX_WORDS);
        end
      end
      ev.truncated = slot.meta.prs.truncated;
      ev.parse_err = slot.meta.prs.parse_err;

      n_skipped += int'(is_skipped(slot));
      n_latency_sat += int'(time_difference(egress, slot.meta.sb.ig_ts) > LAT_MAX);
      n_wrap += int'(egress[47:0] < slot.meta.sb.ig_ts && time_difference(
          egress, slot.meta.sb.ig_ts
      ) <= LAT_MAX);
    endfunction

    // -------------------------------------------------------------------------
    // One cycle of inputs
    // -------------------------------------------------------------------------
    function void model_cycle(input bit reset_now, input hp_slot_t slot,
                              input logic [TIME_W-1:0] time_ns, input rb_req_t req, input bit beat,
                              input int lport, input int bytes);
      int                   index;
      tel_result_t          tel;
      frame_events_t        ev;
      logic          [31:0] rdata;
      tmd_write_t           write;
      bit                   hit;

      // Reset empties the pipeline and returns every register
      if (reset_now) begin
        reset_state();
        for (int d = 1; d <= TMD_LAT; d++) begin
          index                = exp_index(cycle + longint'(d));
          exp_valid[index]     = 1'b1;
          exp_kind_only[index] = 1'b1;
          exp_tel[index]       = '0;
          exp_events[index]    = '0;
        end
        exp_rsp_valid[exp_index(cycle+1)] = 1'b1;
        exp_rsp[exp_index(cycle+1)] = '0;
        return;
      end

      // Slot leaving TMD_LAT cycles later
      index                = exp_index(cycle + longint'(TMD_LAT));
      exp_valid[index]     = 1'b1;
      exp_kind_only[index] = 1'b0;
      exp_slot[index]      = slot;
      exp_tel[index]       = '0;
      exp_events[index]    = '0;
      if (slot.kind == SLOT_FRAME) begin
        model_frame(slot, time_ns, tel, ev);
        exp_tel[index]    = tel;
        exp_events[index] = ev;
        frames++;
      end

      // Register response in the next cycle
      index = exp_index(cycle + 1);
      exp_rsp_valid[index] = 1'b1;
      exp_rsp[index] = '0;
      if (req.valid && req.write) begin
        hit = cfg_po.write(req.addr, req.wdata);
        if (hit) begin
          write.effective = cycle + 2;
          write.addr = req.addr;
          write.data = req.wdata;
          pending_writes.push_back(write);
        end
        exp_rsp[index].ack = hit;
      end else if (req.valid) begin
        hit = cfg_po.read(req.addr, rdata);
        exp_rsp[index].ack = hit;
        exp_rsp[index].rdata = rdata;
        n_reg_reads += int'(hit);
      end

      // Output beat, then the interval end
      if (beat) begin
        count[lport] += longint'(bytes);
      end
      if (interval_pos == interval_len - 1) begin
        for (int p = 0; p < NUM_LPORTS; p++) begin
          util[p] = average_step(util[p], count[p], cfg_eff.util_k);
          n_util_nonzero += int'(util[p] != 0);
          count[p] = 0;
        end
        n_util_updates++;
        interval_pos = 0;
        interval_len = (cfg_eff.util_interval == 0) ? 1 : longint'(cfg_eff.util_interval);
      end else begin
        interval_pos++;
      end
    endfunction

    // Writes are visible from the second cycle after their request
    function void advance();
      bit hit;
      cycle++;
      while (pending_writes.size() > 0 && pending_writes[0].effective <= cycle) begin
        hit = cfg_eff.write(pending_writes[0].addr, pending_writes[0].data);
        if (!hit) begin
          error("pending write to an unknown register");
        end
        void'(pending_writes.pop_front());
      end
    endfunction

    // -------------------------------------------------------------------------
    // Outputs of the current cycle
    // -------------------------------------------------------------------------
    function void check(input hp_slot_t slot_out, input tel_result_t tel_out,
                        input frame_events_t events, input rb_rsp_t rb_rsp,
                        input logic [31:0] node_id, input logic [7:0] sink_ports);
      int index;
      index = exp_index(cycle);

      if (node_id !== cfg_eff.node_id) begin
        error($sformatf("o_node_id %h, expected %h", node_id, cfg_eff.node_id));
      end
      if (sink_ports !== cfg_eff.sink_ports) begin
        error($sformatf("o_sink_ports %h, expected %h", sink_ports, cfg_eff.sink_ports));
      end

      if (exp_rsp_valid[index]) begin
        if (rb_rsp !== exp_rsp[index]) begin
          error($sformatf(
                "register response ack %b err %b data %h, expected ack %b data %h",
                rb_rsp.ack,
                rb_rsp.err,
                rb_rsp.rdata,
                exp_rsp[index].ack,
                exp_rsp[index].rdata
                ));
        end
        exp_rsp_valid[index] = 1'b0;
      end

      if (!exp_valid[index]) begin
        error("no expectation for this cycle");
        return;
      end
      exp_valid[index] = 1'b0;

      if (exp_kind_only[index]) begin
        if (slot_out.kind !== SLOT_EMPTY) begin
          error($sformatf("slot kind %0d after reset, expected empty", slot_out.kind));
        end
      end else if (slot_out !== exp_slot[index]) begin
        error($sformatf(
              "slot differs from the input slot (kind %0d, expected %0d)",
              slot_out.kind,
              exp_slot[index].kind
              ));
      end

      if (tel_out !== exp_tel[index]) begin
        error("telemetry result differs");
        if (errors <= MAX_PRINTED) begin
          $display("  got      insert %0d words %0d md_words %0d edit %0d shim %h tel0 %h sink %0d%0d",
                   tel_out.insert, tel_out.words, tel_out.md_words, tel_out.tel_edit,
                   tel_out.shim_new, tel_out.tel0_new, tel_out.sink, tel_out.sink_err);
          $display("  expected insert %0d words %0d md_words %0d edit %0d shim %h tel0 %h sink %0d%0d",
                   exp_tel[index].insert, exp_tel[index].words, exp_tel[index].md_words,
                   exp_tel[index].tel_edit, exp_tel[index].shim_new, exp_tel[index].tel0_new,
                   exp_tel[index].sink, exp_tel[index].sink_err);
          for (int w = 0; w < MD_MAX_WORDS; w++) begin
            if (tel_out.md[w] !== exp_tel[index].md[w]) begin
              $display("  md[%0d] %h, expected %h", w, tel_out.md[w], exp_tel[index].md[w]);
            end
          end
        end
      end

      if (events !== exp_events[index]) begin
        error($sformatf("events %b, expected %b", events, exp_events[index]));
      end
    endfunction

    function void summary();
      $display("tb_tmd: %0d cycles, %0d frames, %0d register reads", cycle, frames, n_reg_reads);
      $display("tb_tmd: inserted %0d (no words %0d, twelve words %0d), rhc zero %0d", n_inserted,
               n_no_words, n_twelve_words, n_hop);
      $display("tb_tmd: MTU or length %0d, mismatch %0d, skipped %0d", n_mtu, n_mismatch,
               n_skipped);
      $display("tb_tmd: MTU met %0d, passed by one %0d, shim overflow %0d, length unknown %0d",
               n_mtu_exact, n_mtu_plus_one, n_shim_overflow, n_len_unknown);
      $display("tb_tmd: saturated latency %0d, wrapped timestamp %0d, back-to-back queue %0d",
               n_latency_sat, n_wrap, n_same_queue_b2b);
      $display("tb_tmd: interval ends %0d, nonzero port averages %0d, util words read %0d",
               n_util_updates, n_util_nonzero, n_util_read);
      $display("tb_tmd: sink %0d (block ends at the length %0d), sink error %0d (short %0d, %s %0d, %s %0d)",
               n_sink, n_sink_at_length, n_sink_err, n_sink_short, "length unknown",
               n_sink_unknown, "one byte past", n_sink_past_length);
    endfunction
  endclass

  // ===========================================================================
  // Stimulus
  // ===========================================================================
  class tmd_gen;
    mi_tb_pkg::mi_tb_random              rng;
    tmd_cfg                              cfg;
    logic                   [TIME_W-1:0] time_now;

    function new(input longint unsigned seed, input tmd_cfg software_view);
      rng = new(seed);
      cfg = software_view;
      time_now = TIME_W'(rng.next());
    endfunction

    function hp_slot_t empty_slot();
      hp_slot_t slot;
      slot = hp_slot_t'(rng.bits(SLOT_BITS));
      slot.kind = SLOT_EMPTY;
      return slot;
    endfunction

    function logic [15:0] random_bitmap();
      case (rng.below(
          8
      ))
        0: return 16'hFFFF;
        1: return 16'h0000;
        2: return 16'h1 << rng.below(16);
        3: return 16'hFFC0;
        default: return 16'(rng.next());
      endcase
    endfunction

    function logic [DEPTH_W-1:0] random_depth();
      case (rng.below(
          6
      ))
        0: return DEPTH_W'(DEPTH_MAX);
        1: return DEPTH_W'(DEPTH_MAX - 1 - int'(rng.below(3)));
        2: return DEPTH_W'(rng.below(16));
        default: return DEPTH_W'(rng.below(DEPTH_MAX + 1));
      endcase
    endfunction

    // Ingress timestamp some distance before the current time
    function logic [TS_W-1:0] random_ig_ts();
      longint unsigned distance;
      case (rng.below(
          10
      ))
        0: distance = LAT_MAX - 2 + longint'(rng.below(5));
        1: distance = longint'(rng.below(4));
        2: distance = rng.next() & TS_MASK;
        3: distance = TS_MASK - longint'(rng.below(3));
        default: distance = longint'(rng.below(1 << 20));
      endcase
      return TS_W'((longint'(time_now) - distance) & TS_MASK);
    endfunction

    // Frame of random content with telemetry fields in useful ranges
    function hp_slot_t random_frame(input int eligible_pct);
      hp_slot_t        slot;
      logic     [15:0] bitmap;
      int              n;
      int              port;

      slot = hp_slot_t'(rng.bits(SLOT_BITS));
      slot.kind = SLOT_FRAME;
      slot.meta.rx = rng.chance(4) ? 4'(1 << rng.below(4)) : '0;
      slot.meta.prs.truncated = rng.chance(3);
      slot.meta.prs.parse_err = !slot.meta.prs.truncated && rng.chance(3);
      slot.meta.sb.deq_depth = random_depth();
      slot.meta.sb.enq_depth = random_depth();
      slot.meta.sb.ig_ts = random_ig_ts();

      bitmap = random_bitmap();
      n = bitmap_words(bitmap);
      slot.meta.tel1[31:16] = bitmap;
      slot.ctrl.sink = rng.chance(25);
      if (rng.chance(eligible_pct)) begin
        slot.meta.prs.shim_found = 1'b1;
        slot.meta.shim[31:28] = 4'd1;
        slot.meta.tel0[31:28] = 4'd1;
        slot.ctrl.ins_disable = 1'b0;
      end else begin
        case (rng.below(
            4
        ))
          0: slot.meta.prs.shim_found = 1'b0;
          1: slot.meta.shim[31:28] = 4'(2 + rng.below(14));
          2: slot.meta.tel0[31:28] = rng.chance(50) ? 4'd0 : 4'(2 + rng.below(14));
          default: slot.ctrl.ins_disable = 1'b1;
        endcase
      end
      slot.meta.tel0[12:8] = rng.chance(8) ? 5'(rng.next()) : 5'(n);
      case (rng.below(
          10
      ))
        0: slot.meta.tel0[7:0] = 8'd0;
        1: slot.meta.tel0[7:0] = 8'd1;
        2: slot.meta.tel0[7:0] = 8'd255;
        default: slot.meta.tel0[7:0] = 8'(rng.next());
      endcase
      case (rng.below(
          8
      ))
        0: slot.meta.shim[23:16] = 8'(255 - n);
        1: slot.meta.shim[23:16] = 8'(256 - n);
        default: slot.meta.shim[23:16] = 8'(3 + rng.below(200));
      endcase

      // Lengths around the MTU of the port, and now and then a length the
      // parser could not find, with length 0 or any other
      port = int'(slot.meta.sb.eg_port[2:0]);
      case (rng.below(
          6
      ))
        0: slot.meta.frame_len = LEN_W'(cfg.mtu[port] - 4 * n);
        1: slot.meta.frame_len = LEN_W'(cfg.mtu[port] - 4 * n + 1);
        2: slot.meta.frame_len = LEN_W'(rng.next());
        default: slot.meta.frame_len = LEN_W'(60 + rng.below(9157));
      endcase
      slot.meta.len_unknown = rng.chance(8);
      slot.meta.len_from_ip = !slot.meta.len_unknown && rng.chance(50);
      if (slot.meta.len_unknown && rng.chance(75)) begin
        slot.meta.frame_len = '0;
      end

      // A sink block that ends near the length
      if (slot.ctrl.sink && rng.chance(40)) begin
        slot.meta.shim_off = 8'(2 * rng.below(128));
        if (rng.chance(10)) slot.meta.shim[23:16] = 8'(rng.below(3));
        slot.meta.frame_len = LEN_W'(int'(slot.meta.shim_off) + 4 * int'(slot.meta.shim[23:16]) +
                                     int'(rng.below(3)) - 1);
      end
      return slot;
    endfunction

    function hp_slot_t random_slot(input int frame_pct);
      hp_slot_t slot;
      if (rng.chance(frame_pct)) begin
        return random_frame(75);
      end
      slot = hp_slot_t'(rng.bits(SLOT_BITS));
      slot.kind = rng.chance(50) ? SLOT_MAINT : SLOT_EMPTY;
      return slot;
    endfunction

    // Processed frame that reaches the insertion case unless changed
    function hp_slot_t clean_frame(input logic [15:0] bitmap);
      hp_slot_t slot;
      slot = random_frame(100);
      slot.meta.rx = '0;
      slot.meta.prs.truncated = 1'b0;
      slot.meta.prs.parse_err = 1'b0;
      slot.meta.tel1[31:16] = bitmap;
      slot.meta.tel0[12:8] = 5'(bitmap_words(bitmap));
      slot.meta.tel0[7:0] = 8'(1 + rng.below(255));
      slot.meta.shim[23:16] = 8'(3 + rng.below(100));
      slot.meta.frame_len = LEN_W'(60 + rng.below(1400));
      slot.meta.len_unknown = 1'b0;
      slot.ctrl.sink = 1'b0;
      return slot;
    endfunction

    // Sink frame whose block of length words ends delta bytes past the
    // header-path length
    function hp_slot_t sink_frame(input int length, input int delta);
      hp_slot_t slot;
      slot = clean_frame(random_bitmap());
      slot.ctrl.sink = 1'b1;
      slot.meta.shim[23:16] = 8'(length);
      slot.meta.shim_off = 8'(2 * rng.below(128));
      slot.meta.frame_len = LEN_W'(int'(slot.meta.shim_off) + 4 * length - delta);
      return slot;
    endfunction
  endclass

endpackage
