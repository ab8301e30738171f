// =============================================================================
// tb_prs.sv : parser unit testbench
// =============================================================================

module tb_prs;
  import mi_pkg::*;
  import mi_tb_pkg::*;
  import mi_prs_tb_pkg::*;

  localparam int RING = 64;
  localparam int MAX_PRINTED = 30;
  localparam int UNUSED_STATE = 200;
  localparam int PS_EXP = 19;
  localparam int ALT_SHIM_PORT = 6000;
  localparam int ALT_DSCP_VALUE = 'h10;
  localparam int ALT_DSCP_MASK = 'h30;
  localparam int ETHERTYPE_EXP = 'h88B5;
  localparam int BLOCK_STEPS = 300;
  localparam logic [15:0] BANK_BASE[2] = '{16'h2000, 16'h3000};

  // Coded headers of the telemetry block tests
  typedef struct packed {
    logic [7:0] code;
    hdr_class_e hclass;
    logic [7:0] length;
    logic [3:0] inst;
  } block_code_t;

  localparam int BI_SHIM = 1;
  localparam int BI_SHIM2 = 2;
  localparam int BI_TEL = 3;
  localparam int BI_OTHER = 4;
  localparam int BI_END = 5;

  localparam block_code_t BLOCK_CODES[10] = '{
      '{8'h00, HC_OTHER, 8'd2, 4'(BI_END)},
      '{8'h51, HC_SHIM, 8'd4, 4'(BI_SHIM)},
      '{8'h52, HC_SHIM, 8'd8, 4'(BI_SHIM)},
      '{8'h53, HC_SHIM, 8'd4, 4'(BI_SHIM2)},
      '{8'h61, HC_TEL, 8'd8, 4'(BI_TEL)},
      '{8'h62, HC_TEL, 8'd4, 4'(BI_TEL)},
      '{8'h11, HC_OTHER, 8'd4, 4'(BI_OTHER)},
      '{8'h12, HC_OTHER, 8'd4, 4'(BI_SHIM)},
      '{8'h13, HC_OTHER, 8'd4, 4'(BI_TEL)},
      '{8'h14, HC_UDP, 8'd4, 4'(BI_OTHER)}
  };

  // ===========================================================================
  // Clock, watchdog and DUT
  // ===========================================================================
  logic                      clk;
  logic                      rst_n;
  rx_slot_t                  slot_in;
  hp_slot_t                  slot_out;
  hp_side_t                  side_out;
  rb_req_t                   rb_req;
  rb_rsp_t                   rb_rsp;
  logic                      switch_pending;
  logic                      active_bank;
  logic     [NUM_LPORTS-1:0] sink_ports;

  longint                    cycle;
  int                        cycle_limit;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial cycle_limit = max_cycles(400_000);

  always @(posedge clk) begin
    if (cycle > longint'(cycle_limit)) begin
      $fatal(1, "watchdog: no completion after %0d cycles", cycle);
    end
  end

  mi_prs u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_slot          (slot_in),
      .o_slot          (slot_out),
      .o_side          (side_out),
      .i_rb_req        (rb_req),
      .o_rb_rsp        (rb_rsp),
      .i_switch_pending(switch_pending),
      .o_active_bank   (active_bank),
      .i_sink_ports    (sink_ports)
  );

  // ===========================================================================
  // Environment
  // ===========================================================================
  // Methods live in a class, so the simulator compiles each of them once
  // instead of expanding every call inside the test process.
  class prs_env;

    // ===========================================================================
    // Scoreboard
    // ===========================================================================
    typedef struct {
      bit         valid;
      slot_kind_e kind;
      bit         check_maint;
      maint_t     maint;
      hp_slot_t   slot;
      hp_side_t   side;
    } exp_slot_t;

    typedef struct {
      bit        ack;
      bit        err;
      bit [31:0] rdata;
    } exp_rsp_t;

    exp_slot_t                    ring              [RING];
    exp_rsp_t                     rsp_exp;
    exp_rsp_t                     rsp_next;
    tb_bank_t                     shadow            [   2];
    bit                           model_bank;
    bit                           model_bank_next;
    logic        [NUM_LPORTS-1:0] sink_ports_before;
    mi_tb_random                  rng;
    int                           errors;
    int                           printed;

    // Register writes of a program load, issued while no switch is pending
    rb_req_t                      prog_queue        [   $];
    int                           prog_rate;
    int                           probe_rate;

    // Outcome counts from the reference
    int                           n_frames;
    int                           n_clean;
    int                           n_truncated;
    int                           n_parse_err;
    int                           n_shim;
    int                           n_bypass;
    int                           n_full_steps;
    int                           n_maint;
    int                           n_switch;
    int                           n_refused;
    int                           n_reads;
    int                           n_long;
    int                           n_resets;
    int                           n_sink;
    int                           n_sink_changed;

    function void fail(input string message);
      errors++;
      if (printed < MAX_PRINTED) begin
        $display("ERROR cycle %0d: %s", cycle, message);
        printed++;
      end
    endfunction

    function void check_frame(input hp_slot_t want, input hp_side_t want_side, input hp_slot_t got,
                              input hp_side_t got_side);
      string tag;
      ctrl_t want_ctrl;
      tag = $sformatf("frame tag %0d", want.meta.tag);
      if (got_side.tag !== want_side.tag) begin
        fail($sformatf("%s side tag %0d", tag, got_side.tag));
      end
      for (int c = 0; c < NUM_CONT; c++) begin
        if (got.body.hv[c] !== want.body.hv[c] || got_side.loc[c] !== want_side.loc[c]) begin
          fail($sformatf(
               "%s container %0d: got %08h loc %0b/%0d/%h, want %08h loc %0b/%0d/%h",
               tag,
               c,
               got.body.hv[c],
               got_side.loc[c].valid,
               got_side.loc[c].offset,
               got_side.loc[c].byte_mask,
               want.body.hv[c],
               want_side.loc[c].valid,
               want_side.loc[c].offset,
               want_side.loc[c].byte_mask
               ));
        end
      end
      for (int i = 0; i < NUM_INST; i++) begin
        if (got.meta.hdr[i] !== want.meta.hdr[i]) begin
          fail($sformatf(
               "%s instance %0d: got %0b/%0d/%0d, want %0b/%0d/%0d",
               tag,
               i,
               got.meta.hdr[i].valid,
               got.meta.hdr[i].hclass,
               got.meta.hdr[i].offset,
               want.meta.hdr[i].valid,
               want.meta.hdr[i].hclass,
               want.meta.hdr[i].offset
               ));
        end
      end
      if (got.meta.prs !== want.meta.prs) begin
        fail($sformatf(
             "%s status: got shim %0b trunc %0b err %0b state %0d, want %0b %0b %0b %0d",
             tag,
             got.meta.prs.shim_found,
             got.meta.prs.truncated,
             got.meta.prs.parse_err,
             got.meta.prs.final_state,
             want.meta.prs.shim_found,
             want.meta.prs.truncated,
             want.meta.prs.parse_err,
             want.meta.prs.final_state
             ));
      end
      if (got.meta.frame_len !== want.meta.frame_len || got.meta.len_from_ip !== want.meta.len_from_ip ||
          got.meta.len_unknown !== want.meta.len_unknown) begin
        fail($sformatf(
             "%s length: got %0d ip %0b unknown %0b, want %0d %0b %0b",
             tag,
             got.meta.frame_len,
             got.meta.len_from_ip,
             got.meta.len_unknown,
             want.meta.frame_len,
             want.meta.len_from_ip,
             want.meta.len_unknown
             ));
      end
      if (got.meta.shim_off !== want.meta.shim_off || got.meta.shim !== want.meta.shim ||
          got.meta.tel0 !== want.meta.tel0 || got.meta.tel1 !== want.meta.tel1) begin
        fail($sformatf(
             "%s block at %0d words %08h %08h %08h, want at %0d words %08h %08h %08h",
             tag,
             got.meta.shim_off,
             got.meta.shim,
             got.meta.tel0,
             got.meta.tel1,
             want.meta.shim_off,
             want.meta.shim,
             want.meta.tel0,
             want.meta.tel1
             ));
      end
      if (got.meta.sb !== want.meta.sb || got.meta.rx !== want.meta.rx ||
          got.meta.bank !== want.meta.bank || got.meta.tag !== want.meta.tag) begin
        fail($sformatf(
             "%s copied fields: bank %0b tag %0d rx %h, want bank %0b tag %0d rx %h",
             tag,
             got.meta.bank,
             got.meta.tag,
             got.meta.rx,
             want.meta.bank,
             want.meta.tag,
             want.meta.rx
             ));
      end
      // The sink bit is SINK_PORTS as the slot leaves, for its local port
      want_ctrl = '0;
      want_ctrl.sink = sink_ports[want.meta.sb.eg_port[LPORT_W-1:0]];
      if (got.dirty !== '0 || got.ctrl !== want_ctrl) begin
        fail($sformatf(
             "%s dirty %h ctrl %h, want dirty 0 ctrl %h", tag, got.dirty, got.ctrl, want_ctrl));
      end
      n_sink += int'(want_ctrl.sink);
      n_sink_changed += int'(sink_ports != sink_ports_before);
    endfunction

    function int ring_index(input int ahead);
      return int'((cycle + longint'(ahead)) % longint'(RING));
    endfunction

    function void check_cycle();
      exp_slot_t want;
      want = ring[ring_index(0)];
      ring[ring_index(0)].valid = 1'b0;
      if (!want.valid) begin
        fail("no expectation recorded for this cycle");
      end else if (slot_out.kind !== want.kind) begin
        fail($sformatf("slot kind %0d, want %0d", slot_out.kind, want.kind));
      end else if (want.kind == SLOT_FRAME) begin
        check_frame(want.slot, want.side, slot_out, side_out);
      end else if (want.check_maint && slot_out.body.maint.req !== want.maint) begin
        fail($sformatf(
             "maintenance field changed: table %0d done %0b, want table %0d done %0b",
             slot_out.body.maint.req.table_id,
             slot_out.body.maint.req.done,
             want.maint.table_id,
             want.maint.done
             ));
      end

      if (rb_rsp.ack !== rsp_exp.ack || rb_rsp.err !== rsp_exp.err ||
          rb_rsp.rdata !== rsp_exp.rdata) begin
        fail($sformatf(
             "register response %0b/%0b/%08h, want %0b/%0b/%08h",
             rb_rsp.ack,
             rb_rsp.err,
             rb_rsp.rdata,
             rsp_exp.ack,
             rsp_exp.err,
             rsp_exp.rdata
             ));
      end
      if (active_bank !== model_bank) begin
        fail($sformatf("active bank %0b, want %0b", active_bank, model_bank));
      end
    endfunction

    // ===========================================================================
    // Drive one cycle
    // ===========================================================================
    function void count_outcome(input hp_slot_t want, input tb_walk_info_t info,
                                input rx_slot_t slot);
      n_frames++;
      if (slot.rx != '0) n_bypass++;
      else if (want.meta.prs.truncated) n_truncated++;
      else if (want.meta.prs.parse_err) n_parse_err++;
      else n_clean++;
      if (want.meta.prs.shim_found) n_shim++;
      if (info.steps == PRS_STEPS) n_full_steps++;
      if (!slot.len_final) n_long++;
    endfunction

    function void expect_rsp(input rb_req_t req);
      bit          in_bank;
      bit          bank;
      int unsigned offset;
      rsp_next = '{0, 0, '0};
      if (!req.valid) return;
      in_bank = (req.addr[15:13] == 3'b001);
      bank    = req.addr[12];
      offset  = 32'(req.addr[11:0]);
      if (!in_bank || !bank_mapped(offset)) return;
      rsp_next.ack = 1'b1;
      if (req.write) begin
        if (bank == model_bank || switch_pending) begin
          rsp_next.err = 1'b1;
          n_refused++;
        end else begin
          bank_write(shadow[bank], offset, req.wdata);
        end
      end else begin
        rsp_next.rdata = bank_read(shadow[bank], offset);
        n_reads++;
      end
    endfunction

    // SINK_PORTS changes now and then, so a frame can meet a change in its
    // last cycle in the parser
    function void drive_sink_ports();
      sink_ports_before = sink_ports;
      if (rng.chance(3)) begin
        sink_ports = NUM_LPORTS'(rng.next());
      end
    endfunction

    function void drive(input rx_slot_t slot, input rb_req_t req);
      exp_slot_t     want;
      tb_walk_info_t info;
      slot_in = slot;
      rb_req = req;
      rst_n = 1'b1;
      model_bank_next = model_bank;
      drive_sink_ports();

      want = '{
          valid: 1'b1,
          kind: slot.kind,
          check_maint: 1'b1,
          maint: slot.maint,
          slot: '0,
          side: '0
      };
      if (slot.kind == SLOT_FRAME) begin
        want.slot = ref_parse(shadow[model_bank], slot, model_bank, info, want.side);
        count_outcome(want.slot, info, slot);
      end else if (slot.kind == SLOT_MAINT) begin
        n_maint++;
        if (slot.maint.table_id == TBL_BANK) begin
          want.maint.done = 1'b1;
          model_bank_next = !model_bank;
          n_switch++;
        end
      end
      ring[ring_index(PRS_LAT)] = want;
      expect_rsp(req);
    endfunction

    task step();
      @(posedge clk);
      cycle++;
      model_bank = model_bank_next;
      rsp_exp    = rsp_next;
      @(negedge clk);
      check_cycle();
    endtask

    // Reset for the cycle being driven; the edge that ends it clears the unit.
    function void reset_cycle(input rx_slot_t slot, input rb_req_t req);
      drive_sink_ports();
      slot_in        = slot;
      rb_req         = req;
      rst_n          = 1'b0;
      switch_pending = 1'b0;
      for (int k = 1; k <= PRS_LAT; k++) begin
        ring[ring_index(k)] = '{valid: 1'b1, kind: SLOT_EMPTY, check_maint: 1'b0, maint: '0,
                                slot: '0, side: '0};
      end
      rsp_next        = '{0, 0, '0};
      model_bank_next = 1'b0;
      bank_clear(shadow[0]);
      bank_clear(shadow[1]);
      prog_queue.delete();
    endfunction

    // ===========================================================================
    // Stimulus helpers
    // ===========================================================================
    function rx_slot_t empty_slot();
      rx_slot_t slot;
      slot       = $bits(rx_slot_t)'(rng.bits($bits(rx_slot_t)));
      slot.kind  = SLOT_EMPTY;
      slot.maint = $bits(maint_t)'(rng.bits($bits(maint_t)));
      return slot;
    endfunction

    function rx_slot_t maint_slot(input bit bank_switch);
      rx_slot_t slot;
      slot            = empty_slot();
      slot.kind       = SLOT_MAINT;
      slot.maint.done = 1'b0;
      if (bank_switch) begin
        slot.maint.table_id = TBL_BANK;
        slot.maint.op       = MOP_WRITE;
      end else begin
        slot.maint.table_id = table_e'(rng.below(7));
      end
      return slot;
    endfunction

    function rb_req_t reg_req(input bit write, input bit bank, input int unsigned offset,
                              input bit [31:0] data);
      rb_req_t req;
      req.valid = 1'b1;
      req.write = write;
      req.addr  = BANK_BASE[bank] | 16'(offset);
      req.wdata = write ? data : '0;
      return req;
    endfunction

    function int unsigned random_mapped_offset();
      case (rng.below(
          4
      ))
        0: return rng.below(PG_ENTRIES) * PRS_ENTRY_BYTES + 4 * rng.below(8);
        1: return PRS_REG_CMAP + 4 * rng.below(NUM_CONT);
        2: return PRS_REG_INIT + 4 * rng.below(3);
        default: return 4 * rng.below('h200);
      endcase
    endfunction

    // A read anywhere, a write that must be refused, or an address nobody owns
    function rb_req_t probe_req();
      rb_req_t req;
      int unsigned pick;
      pick = rng.below(10);
      if (pick < 5) begin
        req = reg_req(1'b0, rng.chance(50), random_mapped_offset(), '0);
      end else if (pick < 8) begin
        req = reg_req(
            1'b1,
            switch_pending ? rng.chance(
                50
            ) : model_bank,
            random_mapped_offset(),
            32'(rng.next())
        );
      end else begin
        req = reg_req(rng.chance(50), rng.chance(50), 'h90C + 4 * rng.below('h3F0 / 4),
                      32'(rng.next()));
      end
      return req;
    endfunction

    task tick(input rx_slot_t slot);
      rb_req_t req;
      req = '0;
      if (prog_queue.size() != 0 && !switch_pending && rng.chance(prog_rate)) begin
        req = prog_queue.pop_front();
      end else if (rng.chance(probe_rate)) begin
        req = probe_req();
      end
      drive(slot, req);
      step();
    endtask

    task tick_req(input rx_slot_t slot, input rb_req_t req);
      drive(slot, req);
      step();
    endtask

    function void queue_program(input bit bank, input prs_reg_write_t writes[$]);
      foreach (writes[i]) begin
        prog_queue.push_back(reg_req(1'b1, bank, writes[i].offset, writes[i].data));
      end
    endfunction

    // Program loads stay on the inactive bank, so frames can pass meanwhile.
    task load_program(input bit bank, input prs_reg_write_t writes[$]);
      if (bank == model_bank) fail("testbench tried to load the active bank");
      queue_program(bank, writes);
      while (prog_queue.size() != 0) tick(empty_slot());
    endtask

    // Request, switch slot and its way out of the unit
    task switch_bank(input int traffic_percent);
      switch_pending = 1'b1;
      repeat (rng.below(4)) tick(traffic_slot(traffic_percent));
      tick(maint_slot(1'b1));
      repeat (PRS_LAT + rng.below(6)) tick(traffic_slot(traffic_percent));
      switch_pending = 1'b0;
    endtask

    task drain();
      repeat (PRS_LAT + 2) tick(empty_slot());
    endtask

    // ===========================================================================
    // Programs
    // ===========================================================================
    function void entry_writes(
        ref prs_reg_write_t writes[$], input int unsigned index, input int unsigned state,
        input bit [31:0] value, input bit [31:0] mask, input int unsigned next,
        input int unsigned next_key, input int unsigned next_len, input int unsigned inst,
        input int unsigned hclass, input int unsigned len_word);
      int unsigned base;
      base = index * PRS_ENTRY_BYTES;
      writes.push_back('{base + 'h00, value});
      writes.push_back('{base + 'h04, (1 << 31) | state});
      writes.push_back('{base + 'h08, mask});
      writes.push_back('{base + 'h0C, 'hFF});
      writes.push_back('{base + 'h10,
                       (hclass << 28) | (inst << 24) | (next_len << 16) | (next_key << 8) | next});
      writes.push_back('{base + 'h14, len_word});
    endfunction

    // The default program with a test ethertype ahead of the Ethernet
    // catch-all, a state whose lengths can be odd or can loop, another shim
    // port and DSCP, and a rotated container map.
    function void alt_program(output prs_reg_write_t writes[$]);
      prs_graph_row_t graph     [$];
      prs_cmap_row_t  cmap      [$];
      prs_cmap_row_t  rotated   [$];
      prs_reg_write_t extra     [$];
      prs_reg_write_t tail      [$];
      int             catch_all;

      prs_default_graph(graph);
`ifdef MI_REDUCED
      // Room for the test entries in the reduced graph
      graph = graph.find(row) with (row.state != PS_IPV6 && row.state != PS_TCP);
`endif
      catch_all = -1;
      foreach (graph[e]) begin
        if (graph[e].state == PS_ETH && graph[e].mask == 0 && catch_all < 0) catch_all = e;
      end
      graph.insert(catch_all, '{PS_ETH, ETHERTYPE_EXP << 16, 32'hFFFF_0000, 0, 0, UNUSED_STATE});
      prs_graph_writes(graph, writes);

      // Replace the placeholder with the test state
      entry_writes(extra, catch_all, PS_ETH, ETHERTYPE_EXP << 16, 32'hFFFF_0000, PS_EXP, 0, 1,
                   PI_ETH, 0, 14);
      entry_writes(extra, graph.size(), PS_EXP, 32'h0100_0000, 32'hFF00_0000, PS_ACCEPT, 0, 0,
                   PI_TUNNEL, 0, 32'h0000_FE01);
      entry_writes(extra, graph.size() + 1, PS_EXP, 32'h0200_0000, 32'hFF00_0000, PS_EXP, 0, 1,
                   PI_TUNNEL, 0, 32'h0000_FE02);
      entry_writes(extra, graph.size() + 2, PS_EXP, 32'h0300_0000, 32'hFF00_0000, PS_ACCEPT, 0, 0,
                   PI_IETH, 0, 32'h0011_FF00);
      entry_writes(extra, graph.size() + 3, PS_EXP, 32'h0000_0000, 32'h0000_0000, PS_ACCEPT, 0, 0,
                   PI_IETH, 0, 4);
      writes = {writes, extra};

      prs_default_cmap(cmap);
      foreach (cmap[c]) rotated.push_back(cmap[(c+7)%cmap.size()]);
      prs_cmap_writes(rotated, tail);
      writes = {writes, tail};
      writes.push_back('{PRS_REG_INIT, (12 << 8) | PS_ETH});
      writes.push_back('{PRS_REG_SHIM_PORT, ALT_SHIM_PORT});
      writes.push_back('{PRS_REG_SHIM_DSCP, (ALT_DSCP_MASK << 8) | ALT_DSCP_VALUE});
    endfunction

    // Behind an Ethernet header of the test ethertype, every header starts
    // with a code byte that gives its class, length and instance (the table
    // BLOCK_CODES). Code 0 accepts.
    function void block_program(output prs_reg_write_t writes[$]);
      prs_cmap_row_t  cmap[$];
      prs_reg_write_t tail[$];
      writes = {};
      entry_writes(writes, 0, PS_ETH, ETHERTYPE_EXP << 16, 32'hFFFF_0000, PS_EXP, 0, 1, 0,
                   32'(HC_OTHER), 14);
      foreach (BLOCK_CODES[i]) begin
        entry_writes(writes, 1 + i, PS_EXP, 32'(BLOCK_CODES[i].code) << 24, 32'hFF00_0000,
                     (BLOCK_CODES[i].code == 0) ? PS_ACCEPT : PS_EXP, 0, 1,
                     32'(BLOCK_CODES[i].inst), 32'(BLOCK_CODES[i].hclass),
                     32'(BLOCK_CODES[i].length));
      end
      for (int e = 1 + $size(BLOCK_CODES); e < PG_ENTRIES; e++) begin
        for (int r = 0; r < 6; r++) writes.push_back('{e * PRS_ENTRY_BYTES + 4 * r, 0});
      end
      prs_default_cmap(cmap);
      prs_cmap_writes(cmap, tail);
      writes = {writes, tail};
      writes.push_back('{PRS_REG_INIT, (12 << 8) | PS_ETH});
      writes.push_back('{PRS_REG_SHIM_PORT, 0});
      writes.push_back('{PRS_REG_SHIM_DSCP, 0});
    endfunction

    // Frame of coded headers, with code 0 closing it
    function tb_frame block_frame(input int unsigned codes[$]);
      tb_frame frame;
      frame = new(rng);
      frame.eth(ETHERTYPE_EXP);
      foreach (codes[i]) begin
        foreach (BLOCK_CODES[k]) begin
          if (32'(BLOCK_CODES[k].code) == codes[i]) begin
            frame.mark();
            frame.put8(codes[i]);
            frame.fill(32'(BLOCK_CODES[k].length) - 1);
          end
        end
      end
      frame.put8(0);
      frame.fill(1);
      return frame;
    endfunction

    function bit [31:0] sparse_mask();
      bit [31:0] mask;
      mask = '0;
      repeat (rng.below(5)) mask[rng.below(32)] = 1'b1;
      return mask;
    endfunction

    function int unsigned small_offset();
      return rng.chance(85) ? rng.below(24) : rng.below(256);
    endfunction

    // Few states and sparse keys, so random bytes walk deep into the graph
    function void random_program(output prs_reg_write_t writes[$]);
      writes = {};
      for (int e = 0; e < PG_ENTRIES; e++) begin
        int unsigned base;
        bit [31:0] mask;
        int unsigned state_mask;
        int unsigned len_base;
        base       = e * PRS_ENTRY_BYTES;
        mask       = rng.chance(30) ? '0 : sparse_mask();
        state_mask = rng.chance(85) ? 'hFF : rng.below(256);
        len_base   = rng.chance(80) ? 2 * rng.below(16) : rng.below(256);
        writes.push_back('{base + 'h00, 32'(rng.next())});
        writes.push_back('{base + 'h04,
                         (32'(rng.chance(92)) << 31) | (rng.below(4) << 8) | (1 + rng.below(6))});
        writes.push_back('{base + 'h08, mask});
        writes.push_back('{base + 'h0C,
                         (32'(rng.chance(15)) << 9) | (32'(rng.chance(10)) << 8) | state_mask});
        writes.push_back('{base + 'h10,
                         (
                         rng.below(8) << 28
                         ) | (
                         rng.below(16) << 24
                         ) | (
                         small_offset() << 16
                         ) | (
                         small_offset() << 8
                         ) | (
                         rng.chance(15) ? 0 : 1 + rng.below(6)
                         )
                         });
        writes.push_back('{base + 'h14,
                         (
                         rng.below(rng.chance(80) ? 4 : 8) << 20
                         ) | (
                         rng.below(8) << 16
                         ) | (
                         rng.below(256) << 8
                         ) |
                         len_base
                         });
      end
      for (int c = 0; c < NUM_CONT; c++) begin
        writes.push_back('{PRS_REG_CMAP + 4 * c,
                         (
                         32'(rng.chance(85)) << 31
                         ) | (
                         rng.below(16) << 10
                         ) | (
                         (rng.chance(80) ? rng.below(16) : rng.below(64)) << 4
                         ) |
                         rng.below
                         (
                             16
                         )
                         });
      end
      writes.push_back(
          '{PRS_REG_INIT,
          (small_offset() << 16) | (small_offset() << 8) | (rng.chance(95) ? 1 + rng.below(6) : 0)
          });
      writes.push_back('{PRS_REG_SHIM_PORT, rng.chance(50) ? 0 : rng.below(65536)});
      writes.push_back('{PRS_REG_SHIM_DSCP, (rng.below(64) << 8) | rng.below(64)});
    endfunction

    // ===========================================================================
    // Frames
    // ===========================================================================
    function int unsigned pick_dscp(input bit match);
      int unsigned dscp;
      dscp = rng.below(64);
      return match ? (dscp | PRS_DEFAULT_DSCP_VALUE) : (dscp & ~PRS_DEFAULT_DSCP_MASK);
    endfunction

    function void add_block(input tb_frame frame);
      frame.shim(rng.chance(90) ? 1 : rng.below(16), 3 + rng.below(40), rng.below(65536));
      frame.tel(rng.below(32), rng.below(256), rng.below(65536), rng.below(12));
    endfunction

    // Inner or outer layer 4 with what may follow it
    function void add_l4(input tb_frame frame, input int unsigned proto, input bit inner,
                         input bit dscp_match);
      if (proto == 17) begin
        int unsigned pick;
        pick = rng.below(10);
        if (pick < 4) begin
          frame.udp(PRS_DEFAULT_SHIM_PORT);
          add_block(frame);
        end else if (!inner && pick < 6) begin
          frame.udp(PRS_PORT_VXLAN);
          frame.vxlan();
          add_inner(frame);
        end else if (!inner && pick < 8) begin
          frame.udp(PRS_PORT_GENEVE);
          frame.geneve(rng.below(rng.chance(70) ? 8 : 64), rng.chance(90) ? 'h6558 : rng.below(65536
                       ));
          add_inner(frame);
        end else begin
          frame.udp(rng.below(65536));
        end
      end else if (proto == 6) begin
        frame.tcp(5 + rng.below(11));
        if (dscp_match) add_block(frame);
      end
    endfunction

    function int unsigned pick_proto();
      int unsigned pick;
      pick = rng.below(10);
      return (pick < 5) ? 17 : (pick < 9) ? 6 : rng.below(256);
    endfunction

    function void add_ip(input tb_frame frame, input bit v6, input bit inner);
      int unsigned proto;
      bit          match;
      proto = pick_proto();
      match = rng.chance(60);
      if (!v6) begin
        frame.ipv4(rng.chance(60) ? 5 : 5 + rng.below(11), pick_dscp(match), proto);
      end else if (inner) begin
        frame.ipv6(pick_dscp(match), proto);
      end else begin
        int unsigned ext_pick;
        ext_pick = rng.below(4);
        frame.ipv6(pick_dscp(match),
                   (ext_pick == 1 || ext_pick == 3) ? 0 : (ext_pick == 2) ? 43 : proto);
        if (ext_pick == 1 || ext_pick == 3) frame.ext((ext_pick == 3) ? 43 : proto, rng.below(4));
        if (ext_pick >= 2) frame.ext(proto, rng.below(4));
      end
      add_l4(frame, proto, inner, match);
    endfunction

    function void add_inner(input tb_frame frame);
      int unsigned pick;
      pick = rng.below(10);
      frame.eth((pick < 5) ? 'h0800 : (pick < 9) ? 'h86DD : rng.below(65536));
      if (pick < 9) add_ip(frame, pick >= 5, 1'b1);
    endfunction

    function tb_frame random_stack();
      tb_frame     frame;
      int unsigned vlans;
      int unsigned l3;
      int unsigned l3_type;
      frame   = new(rng);
      vlans   = rng.below(3);
      l3      = rng.below(10);
      l3_type = (l3 < 4) ? 'h0800 : (l3 < 9) ? 'h86DD : rng.below(65536);
      if (vlans == 0) begin
        frame.eth(l3_type);
      end else begin
        frame.eth(rng.chance(80) ? 'h8100 : 'h88A8);
        if (vlans == 2) frame.vlan('h8100);
        frame.vlan(l3_type);
      end
      if (l3_type == 'h0800 || l3_type == 'h86DD) add_ip(frame, l3_type == 'h86DD, 1'b0);
      return frame;
    endfunction

    // Total length: whole stack, cut anywhere, or longer than the window
    function int unsigned random_total(input tb_frame frame);
      int unsigned pick;
      pick = rng.below(10);
      if (pick < 3) return frame.header_bytes() + rng.below(40);
      if (pick < 6) return 1 + rng.below(WINDOW);
      return WINDOW + 1 + rng.below(9216 - WINDOW);
    endfunction

    function rx_flags_t random_rx();
      return rng.chance(5) ? rx_flags_t'(1 + rng.below(15)) : '0;
    endfunction

    function rx_slot_t random_frame_slot();
      tb_frame     frame;
      int unsigned total;
      rx_slot_t    slot;
      frame = random_stack();
      total = random_total(frame);
      frame.finish(total);
      if (rng.chance(15)) begin
        repeat (1 + rng.below(4)) frame.data[rng.below(WINDOW)] = 8'(rng.below(256));
      end
      if (rng.chance(5)) begin
        foreach (frame.data[i]) frame.data[i] = 8'(rng.below(256));
      end
      slot = frame_slot(frame, total, random_rx(), 16'(n_frames));
      return slot;
    endfunction

    // Bytes with many zeros, for random programs
    function rx_slot_t noise_frame_slot();
      tb_frame     frame;
      int unsigned total;
      frame = new(rng);
      repeat (WINDOW) frame.put8(rng.chance(35) ? 0 : rng.below(256));
      total = rng.chance(60) ? 1 + rng.below(WINDOW) : WINDOW + 1 + rng.below(2000);
      return frame_slot(frame, total, random_rx(), 16'(n_frames));
    endfunction

    int traffic_mode;

    function rx_slot_t traffic_slot(input int traffic_percent);
      int unsigned pick;
      if (!rng.chance(traffic_percent)) return empty_slot();
      pick = rng.below(100);
      if (pick < 8) return maint_slot(1'b0);
      if (pick < 16) return empty_slot();
      return (traffic_mode == 1) ? noise_frame_slot() : random_frame_slot();
    endfunction

    // ===========================================================================
    // Directed stacks
    // ===========================================================================
    function tb_frame stack_twelve(input bit second_vlan);
      tb_frame frame;
      frame = new(rng);
      frame.eth('h8100);
      if (second_vlan) frame.vlan('h8100);
      frame.vlan('h86DD);
      frame.ipv6(0, 0);
      frame.ext(43, 0);
      frame.ext(17, 1);
      frame.udp(PRS_PORT_GENEVE);
      frame.geneve(3, 'h6558);
      frame.eth('h0800);
      frame.ipv4(6, 0, 17);
      frame.udp(PRS_DEFAULT_SHIM_PORT);
      frame.shim(1, 6, 'h1234);
      frame.tel(3, 9, 'hE000, 2);
      return frame;
    endfunction

    function tb_frame stack_udp_shim();
      tb_frame frame;
      frame = new(rng);
      frame.eth('h0800);
      frame.ipv4(15, 0, 17);
      frame.udp(PRS_DEFAULT_SHIM_PORT);
      frame.shim(1, 5, 'h0004);
      frame.tel(1, 4, 'h8000, 1);
      return frame;
    endfunction

    function tb_frame stack_tcp_shim();
      tb_frame frame;
      frame = new(rng);
      frame.eth('h86DD);
      frame.ipv6(PRS_DEFAULT_DSCP_VALUE | 'h21, 6);
      frame.tcp(15);
      frame.shim(1, 3, 'h0000);
      frame.tel(0, 1, 0, 0);
      return frame;
    endfunction

    function tb_frame stack_vlan_tcp();
      tb_frame frame;
      frame = new(rng);
      frame.eth('h8100);
      frame.vlan('h0800);
      frame.ipv4(15, PRS_DEFAULT_DSCP_VALUE, 6);
      frame.tcp(15);
      frame.shim(1, 5, 'h0004);
      frame.tel(1, 4, 'h8000, 1);
      return frame;
    endfunction

    function tb_frame stack_vxlan();
      tb_frame frame;
      frame = new(rng);
      frame.eth('h0800);
      frame.ipv4(5, 0, 17);
      frame.udp(PRS_PORT_VXLAN);
      frame.vxlan();
      frame.eth('h86DD);
      frame.ipv6(PRS_DEFAULT_DSCP_VALUE | 'h21, 6);
      frame.tcp(8);
      frame.shim(1, 3, 'h0000);
      frame.tel(0, 1, 0, 0);
      return frame;
    endfunction

    function tb_frame stack_geneve_window_end();
      tb_frame frame;
      frame = new(rng);
      frame.eth('h0800);
      frame.ipv4(15, 0, 17);
      frame.udp(PRS_PORT_GENEVE);
      frame.geneve(23, 'h6558);
      frame.eth('h0800);
      frame.ipv4(15, 0, 17);
      frame.udp(PRS_DEFAULT_SHIM_PORT);
      return frame;
    endfunction

    function tb_frame stack_long_hbh();
      tb_frame frame;
      frame = new(rng);
      frame.eth('h86DD);
      frame.ipv6(0, 0);
      frame.ext(17, 30);
      frame.udp(1000);
      return frame;
    endfunction

    // Sends one frame and checks the reference outcome against the intent,
    // so a reference that drifts from the rules is caught as well.
    task send_expect(input tb_frame frame, input int unsigned total, input string what,
                     input int want_trunc, input int want_err, input int want_shim,
                     input int want_state);
      rx_slot_t      slot;
      hp_slot_t      want;
      hp_side_t      want_side;
      tb_walk_info_t info;
      frame.finish(total);
      slot = frame_slot(frame, total, '0, 16'(n_frames));
      want = ref_parse(shadow[model_bank], slot, model_bank, info, want_side);
      if ((want_trunc >= 0 && 32'(want.meta.prs.truncated) != want_trunc) ||
          (want_err >= 0 && 32'(want.meta.prs.parse_err) != want_err) ||
          (want_shim >= 0 && 32'(want.meta.prs.shim_found) != want_shim) ||
          (want_state >= 0 && 32'(want.meta.prs.final_state) != want_state)) begin
        fail($sformatf(
             "reference outcome for %s: trunc %0b err %0b shim %0b state %0d steps %0d",
             what,
             want.meta.prs.truncated,
             want.meta.prs.parse_err,
             want.meta.prs.shim_found,
             want.meta.prs.final_state,
             info.steps
             ));
      end
      tick(slot);
    endtask

    // Sends a frame of coded headers and checks the reference block against
    // the intent: its offset, -1 for no block or -2 for no check
    task send_block(input int unsigned codes[$], input int want_off, input string what);
      tb_frame       frame;
      rx_slot_t      slot;
      hp_slot_t      want;
      hp_side_t      want_side;
      tb_walk_info_t info;
      int unsigned   total;
      frame = block_frame(codes);
      total = rng.chance(50) ? frame.header_bytes() + rng.below(100) : 1000;
      frame.finish(total);
      slot = frame_slot(frame, total, '0, 16'(n_frames));
      want = ref_parse(shadow[model_bank], slot, model_bank, info, want_side);
      if (want_off >= -1 && (want.meta.prs.shim_found != (want_off >= 0) ||
          (want_off >= 0 && 32'(want.meta.shim_off) != want_off))) begin
        fail($sformatf(
             "reference block for %s: found %0b at %0d, want %0d",
             what,
             want.meta.prs.shim_found,
             want.meta.shim_off,
             want_off
             ));
      end
      tick(slot);
    endtask

    // ===========================================================================
    // Tests
    // ===========================================================================
    task test_regs();
      prs_reg_write_t writes[$];
      int unsigned    unmapped[$];

      // Both banks read zero after reset
      for (int b = 0; b < 2; b++) begin
        for (int unsigned offset = 0; offset < 'h90C; offset += 4) begin
          if (bank_mapped(offset)) tick_req(empty_slot(), reg_req(1'b0, b[0], offset, '0));
        end
      end

      // Nobody answers outside the map
      unmapped = '{
          'h1FFC,
          'h290C,
          'h2A00,
          'h2FFC,
          'h390C,
          'h3FFC,
          'h4000,
          'h0000,
          'h8000,
          'hA000,
          'h6000,
          'h2F00
      };
      if (PG_ENTRIES < 64) unmapped.push_back('h2000 + PG_ENTRIES * PRS_ENTRY_BYTES);
      foreach (unmapped[i]) begin
        rb_req_t req;
        req = '{valid: 1'b1, write: 1'b0, addr: 16'(unmapped[i]), wdata: '0};
        tick_req(empty_slot(), req);
        req.write = 1'b1;
        req.wdata = 32'(rng.next());
        tick_req(empty_slot(), req);
      end

      // Writes to the active bank are refused and leave it unchanged
      for (int i = 0; i < 200; i++) begin
        tick_req(empty_slot(), reg_req(1'b1, 1'b0, random_mapped_offset(), 32'(rng.next())));
        tick_req(empty_slot(), reg_req(1'b0, 1'b0, random_mapped_offset(), '0));
      end

      // Every register of the inactive bank, back to back, then read back
      for (int unsigned offset = 0; offset < 'h90C; offset += 4) begin
        if (bank_mapped(offset))
          tick_req(empty_slot(), reg_req(1'b1, 1'b1, offset, 32'(rng.next())));
      end
      for (int unsigned offset = 0; offset < 'h90C; offset += 4) begin
        if (bank_mapped(offset)) tick_req(empty_slot(), reg_req(1'b0, 1'b1, offset, '0));
      end

      // A read in the cycle after a write sees the new value
      for (int i = 0; i < 100; i++) begin
        int unsigned offset;
        offset = random_mapped_offset();
        tick_req(empty_slot(), reg_req(1'b1, 1'b1, offset, 32'(rng.next())));
        tick_req(empty_slot(), reg_req(1'b0, 1'b1, offset, '0));
      end

      // Every write is refused while a switch is pending
      switch_pending = 1'b1;
      for (int i = 0; i < 100; i++) begin
        tick_req(empty_slot(), reg_req(1'b1, rng.chance(50), random_mapped_offset(), 32'(rng.next())
                 ));
        tick_req(empty_slot(), reg_req(1'b0, rng.chance(50), random_mapped_offset(), '0));
      end
      switch_pending = 1'b0;

      // After a switch the other bank is the protected one
      switch_bank(0);
      for (int i = 0; i < 200; i++) begin
        tick_req(empty_slot(), reg_req(
                 rng.chance(50), rng.chance(50), random_mapped_offset(), 32'(rng.next())));
      end

      // Random accesses across switches
      probe_rate = 60;
      for (int round = 0; round < 6; round++) begin
        for (int i = 0; i < 300; i++) begin
          if (rng.chance(30)) begin
            tick_req(empty_slot(), reg_req(
                     1'b1, !model_bank, random_mapped_offset(), 32'(rng.next())));
          end else begin
            tick(empty_slot());
          end
        end
        switch_bank(0);
      end

      // The default program reads back as written
      prs_default_writes(writes);
      load_program(!model_bank, writes);
      foreach (writes[i]) tick_req(empty_slot(), reg_req(1'b0, !model_bank, writes[i].offset, '0));
    endtask

    task test_directed();
      prs_reg_write_t default_writes[$];
      prs_reg_write_t alt_writes    [$];
      prs_reg_write_t block_writes  [$];
      tb_frame        frame;
      tb_frame        stacks        [$];
      bit             default_bank;

      prs_default_writes(default_writes);
      alt_program(alt_writes);
      prog_rate = 100;
      load_program(1'b1, default_writes);
      switch_bank(0);
      default_bank = model_bank;

      // Whole stacks
`ifdef MI_REDUCED
      send_expect(stack_udp_shim(), 400, "IPv4, UDP and telemetry block", 0, 0, 1, 0);
      send_expect(stack_udp_shim(), 120, "IPv4, UDP and telemetry block, short", 0, 0, 1, 0);
      send_expect(stack_tcp_shim(), 300, "IPv6, TCP options, DSCP", 0, 0, 1, 0);
      send_expect(stack_vlan_tcp(), 300, "VLAN tag outside the reduced program", 0, 0, 0, 0);

      // Truncated at every byte of the stacks, so at every header boundary
      stacks = '{stack_udp_shim(), stack_tcp_shim()};
`else
      send_expect(stack_twelve(1'b0), 400, "twelve headers", 0, 0, 1, 0);
      send_expect(stack_twelve(1'b1), 400, "thirteen headers", 0, 1, 0, PS_TEL);
      send_expect(stack_twelve(1'b0), 230, "twelve headers, short", 0, 0, 1, 0);
      send_expect(stack_twelve(1'b1), 230, "thirteen headers, short", 0, 1, 0, PS_TEL);
      send_expect(stack_vlan_tcp(), 300, "VLAN, IPv4 and TCP options, DSCP", 0, 0, 1, 0);
      send_expect(stack_vxlan(), 200, "VXLAN with inner IPv6 and TCP", 0, 0, 1, 0);
      send_expect(stack_long_hbh(), 1000, "extension header past the window", 0, 1, 0, PS_HBH);
      send_expect(stack_long_hbh(), 256, "extension header past the frame", 1, 0, 0, PS_HBH);
      send_expect(stack_geneve_window_end(), 1500, "header ends at byte 256", 0, 1, 0, PS_IUDP);
      send_expect(stack_geneve_window_end(), 256, "frame ends at byte 256", 1, 0, 0, PS_IUDP);

      // Truncated at every byte of the stacks, so at every header boundary
      stacks = '{stack_twelve(1'b0), stack_twelve(1'b1), stack_vlan_tcp(), stack_vxlan()};
`endif
      foreach (stacks[s]) begin
        int unsigned full;
        full = stacks[s].header_bytes();
        for (int unsigned total = 1; total <= full && total <= WINDOW; total++) begin
          tb_frame cut;
          int      boundary;
          cut         = new(rng);
          cut.data    = stacks[s].data;
          cut.ip_off  = stacks[s].ip_off;
          cut.ip_v6   = stacks[s].ip_v6;
          cut.udp_off = stacks[s].udp_off;
          boundary    = -1;
          foreach (stacks[s].starts[h]) begin
            if (stacks[s].starts[h] == total && (s != 1 || h < PRS_STEPS)) boundary = h;
          end
          send_expect(cut, total, $sformatf("stack %0d cut at %0d", s, total),
                      (boundary >= 0) ? 1 : -1, -1, -1, -1);
        end
      end

      // Bypass frames
      for (int i = 0; i < 40; i++) begin
        frame = stack_twelve(1'b0);
        frame.finish(300);
        tick(frame_slot(frame, 300, rx_flags_t'(1 + rng.below(15)), 16'(n_frames)));
      end

      // Lengths from the outer IP header, none, and saturated
      for (int i = 0; i < 40; i++) begin
        frame = random_stack();
        frame.finish(257 + rng.below(9000));
        tick(frame_slot(frame, 257 + rng.below(9000), '0, 16'(n_frames)));
      end
      frame = new(rng);
      frame.eth('h86DD);
      frame.ipv6(0, 59);
      frame.finish(2000);
      frame.data[18] = 8'hFF;
      frame.data[19] = 8'hFF;
      tick(frame_slot(frame, 2000, '0, 16'(n_frames)));
      frame = new(rng);
      frame.eth('h0806);
      frame.finish(2000);
      tick(frame_slot(frame, 2000, '0, 16'(n_frames)));

      // Maintenance and empty slots pass unchanged
      repeat (50) tick(rng.chance(50) ? maint_slot(1'b0) : empty_slot());

      // Odd lengths and a state that loops until the step limit
      load_program(!model_bank, alt_writes);
      switch_bank(0);
      for (int i = 0; i < 80; i++) begin
        int unsigned code;
        int unsigned total;
        code  = 1 + (i % 4);
        total = rng.chance(50) ? 1000 : 100 + rng.below(157);
        frame = new(rng);
        frame.eth(ETHERTYPE_EXP);
        repeat (PRS_STEPS + 2) begin
          case (code)
            1: begin
              frame.put8(1);
              frame.put8(2 * rng.below(20));
            end
            2: begin
              frame.put8(2);
              frame.put8(16);
              frame.fill(16);
            end
            3: begin
              frame.put8(3);
              frame.put8(rng.below(256));
            end
            default: frame.put32(32'(rng.below(256)));
          endcase
        end
        send_expect(frame, total, $sformatf("test header code %0d", code), (code == 4) ? 0 : -1,
                    (code == 1 || (code == 2 && total > WINDOW)) ? 1 : (code == 4) ? 0 : -1, 0,
                    (code == 2 && total > WINDOW) ? PS_EXP : -1);
      end

      // Frames on both sides of a switch between different programs
      for (int round = 0; round < 8; round++) begin
        switch_pending = 1'b1;
        repeat (PRS_LAT) tick(random_frame_slot());
        tick(maint_slot(1'b1));
        repeat (PRS_LAT) tick(random_frame_slot());
        switch_pending = 1'b0;
        repeat (rng.below(3)) tick(random_frame_slot());
      end
      if (model_bank != default_bank) begin
        switch_bank(50);
      end

      // Telemetry block rule: pairs, lone shims, other lengths, and headers
      // recorded later in the instance of the shim or the telemetry header
      block_program(block_writes);
      load_program(!model_bank, block_writes);
      switch_bank(0);
      repeat (2) begin
        send_block('{'h51, 'h61}, 14, "shim and telemetry header");
        send_block('{'h52, 'h61}, -1, "8-byte shim");
        send_block('{'h51, 'h11, 'h51, 'h61}, 22, "lone shim, then a pair");
        send_block('{'h51, 'h53, 'h61}, 18, "two shims, then the telemetry header");
        send_block('{'h51, 'h61, 'h12}, 14, "later header in the shim's instance");
        send_block('{'h51, 'h61, 'h13}, 14, "later header in the telemetry instance");
        send_block('{'h51, 'h61, 'h53, 'h61}, 14, "two pairs");
        send_block('{'h61, 'h51}, -1, "telemetry header ahead of the shim");
        send_block('{'h51, 'h62}, -1, "4-byte telemetry header");
        send_block('{'h51, 'h14, 'h61}, -1, "header between shim and telemetry header");
        send_block('{'h53, 'h12, 'h51, 'h61}, 22, "shim instance reused before the pair");
      end
      for (int i = 0; i < BLOCK_STEPS; i++) begin
        int unsigned codes[$];
        repeat (1 + rng.below(PRS_STEPS)) codes.push_back(32'(BLOCK_CODES[1+rng.below(9)].code));
        send_block(codes, -2, "random codes");
      end
    endtask

    task test_random(input int cycles);
      prs_reg_write_t default_writes[$];
      prs_reg_write_t writes        [$];
      int             traffic;

      prs_default_writes(default_writes);
      prog_rate  = 70;
      probe_rate = 10;
      load_program(1'b1, default_writes);
      switch_bank(0);
      if (traffic_mode == 1) random_program(writes);
      else alt_program(writes);
      queue_program(!model_bank, writes);

      for (int i = 0; i < cycles; i++) begin
        traffic = (i % 4000 < 3000) ? 95 : 50;
        if (prog_queue.size() == 0 && rng.chance(1)) begin
          switch_bank(traffic);
          if (traffic_mode == 1) begin
            random_program(writes);
          end else begin
            case (rng.below(
                3
            ))
              0: writes = default_writes;
              1: alt_program(writes);
              default: random_program(writes);
            endcase
          end
          queue_program(!model_bank, writes);
        end else begin
          tick(traffic_slot(traffic));
        end
      end
    endtask

    task test_reset();
      prs_reg_write_t default_writes[$];
      prs_default_writes(default_writes);
      prog_rate  = 100;
      probe_rate = 10;
      for (int round = 0; round < 6; round++) begin
        load_program(!model_bank, default_writes);
        switch_bank(50);
        repeat (20 + rng.below(60)) tick(traffic_slot(90));

        // Reset in the middle of traffic and possibly of a switch
        if (rng.chance(50)) begin
          switch_pending = 1'b1;
          tick(maint_slot(1'b1));
          repeat (rng.below(PRS_LAT)) tick(traffic_slot(90));
        end
        repeat (1 + rng.below(
            4
        )) begin
          reset_cycle(random_frame_slot(), probe_req());
          step();
        end
        n_resets++;

        // First cycle after reset: a frame and a write, then a read back
        tick_req(random_frame_slot(), reg_req(1'b1, 1'b1, PRS_REG_SHIM_PORT, 32'(rng.next())));
        tick_req(random_frame_slot(), reg_req(1'b0, 1'b1, PRS_REG_SHIM_PORT, '0));
        tick_req(random_frame_slot(), reg_req(1'b0, 1'b0, PRS_REG_INIT, '0));
        repeat (PRS_LAT) tick(traffic_slot(90));
      end
    endtask

    function new(input longint unsigned seed);
      rng          = new(seed);
      errors       = 0;
      printed      = 0;
      prog_rate    = 100;
      probe_rate   = 0;
      traffic_mode = 0;
      model_bank   = 1'b0;
      rsp_exp      = '{0, 0, '0};
      foreach (ring[i]) ring[i].valid = 1'b0;
    endfunction

    // =========================================================================
    // Run one test
    // =========================================================================
    task run(input string name, input int cycles);
      // Reset from whatever state the simulator chose
      rst_n          = 1'b0;
      slot_in        = '0;
      rb_req         = '0;
      switch_pending = 1'b0;
      sink_ports     = NUM_LPORTS'(rng.next());
      @(negedge clk);
      repeat (4) begin
        reset_cycle(empty_slot(), '0);
        @(posedge clk);
        cycle++;
        model_bank = model_bank_next;
        rsp_exp    = rsp_next;
        @(negedge clk);
      end
      n_resets = 0;

      case (name)
        "regs": test_regs();
        "directed": test_directed();
        "random": test_random(cycles);
        "random_prog": begin
          traffic_mode = 1;
          test_random(cycles);
        end
        "reset": test_reset();
        default: fail($sformatf("unknown test %s", name));
      endcase
      drain();

      // Outcomes the test exists for
      $display(
          "tb_prs: %0d cycles, %0d frames: %0d clean, %0d truncated, %0d parse errors, %0d bypass",
          cycle, n_frames, n_clean, n_truncated, n_parse_err, n_bypass);
      $display("tb_prs: %0d telemetry blocks, %0d twelve-step walks, %0d long frames", n_shim,
               n_full_steps, n_long);
      $display(
          "tb_prs: %0d maintenance slots, %0d switches, %0d refused writes, %0d reads, %0d resets",
          n_maint, n_switch, n_refused, n_reads, n_resets);
      $display("tb_prs: %0d frames with the sink bit, %0d leaving as SINK_PORTS changed", n_sink,
               n_sink_changed);
      if (name != "regs" && (n_sink < 10 || n_sink_changed < 3)) begin
        fail("sink bit not exercised");
      end
      case (name)
        "regs": begin
          if (n_refused < 300 || n_reads < 1000 || n_switch < 7) fail("register test too thin");
        end
        "directed", "random": begin
          if (n_truncated < 50 || n_parse_err < 20 || n_shim < 20 || n_full_steps < 3 ||
              n_switch < 3 || n_long < 20 || n_bypass < 5) begin
            fail("frame outcomes not all reached");
          end
        end
        "random_prog": begin
          if (n_truncated < 50 || n_parse_err < 50 || n_clean < 50 || n_full_steps < 10 ||
              n_switch < 3) begin
            fail("frame outcomes not all reached");
          end
        end
        "reset": begin
          if (n_resets < 6 || n_frames < 300) fail("reset test too thin");
        end
        default: ;
      endcase
    endtask
  endclass

  // ===========================================================================
  // Main
  // ===========================================================================
  initial begin
    longint unsigned seed;
    int              cycles;
    string           test_name;
    prs_env          env;

    seed = run_seed();
    if (!$value$plusargs("test=%s", test_name)) test_name = "directed";
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    cycle = 0;
    $display("tb_prs: test %s, seed %0d", test_name, seed);
    env = new(seed);
    env.run(test_name, cycles);
    if (env.errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("ERROR: %0d mismatches", env.errors);
    end
    $finish;
  end

endmodule
