// =============================================================================
// tb_tmd.sv : telemetry metadata unit testbench
// =============================================================================

module tb_tmd;
  import mi_pkg::*;
  import mi_tmd_tb_pkg::*;

  localparam int BYTES_W = $clog2(BEAT_BYTES + 1);

  // ===========================================================================
  // Clock, watchdog and DUT
  // ===========================================================================
  logic                           clk;
  logic                           rst_n;
  logic          [    TIME_W-1:0] time_ns;
  hp_slot_t                       slot_in;
  hp_slot_t                       slot_out;
  tel_result_t                    tel_out;
  rb_req_t                        rb_req;
  rb_rsp_t                        rb_rsp;
  logic          [          31:0] node_id;
  logic          [NUM_LPORTS-1:0] sink_ports;
  logic                           tx_beat;
  logic          [   LPORT_W-1:0] tx_lport;
  logic          [   BYTES_W-1:0] tx_bytes;
  frame_events_t                  events;

  int unsigned                    cycle_limit;
  int unsigned                    cycles_run;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    cycle_limit = mi_tb_pkg::max_cycles(2_000_000);
    cycles_run  = 0;
  end

  always @(posedge clk) begin
    cycles_run <= cycles_run + 1;
    if (cycles_run > cycle_limit) begin
      $fatal(1, "watchdog: no completion after %0d cycles", cycles_run);
    end
  end

  mi_tmd u_dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_time_ns   (time_ns),
      .i_slot      (slot_in),
      .o_slot      (slot_out),
      .o_tel       (tel_out),
      .i_rb_req    (rb_req),
      .o_rb_rsp    (rb_rsp),
      .o_node_id   (node_id),
      .o_sink_ports(sink_ports),
      .i_tx_beat   (tx_beat),
      .i_tx_lport  (tx_lport),
      .i_tx_bytes  (tx_bytes),
      .o_events    (events)
  );

  // ===========================================================================
  // Cycle driver
  // ===========================================================================
  tmd_ref                 ref_model;
  tmd_gen                 gen;
  mi_tb_pkg::mi_tb_random rng;
  int                     time_step_max;
  int                     tx_pct;

  // Drives one cycle, runs the model on it and checks the next cycle
  task automatic step(input hp_slot_t slot, input rb_req_t req = '0);
    bit beat;
    int lport;
    int bytes;

    beat = rng.chance(tx_pct);
    lport = int'(rng.below(NUM_LPORTS));
    bytes = rng.chance(70) ? BEAT_BYTES : int'(rng.below(BEAT_BYTES)) + 1;

    slot_in = slot;
    time_ns = gen.time_now;
    rb_req = req;
    tx_beat = beat;
    tx_lport = LPORT_W'(lport);
    tx_bytes = BYTES_W'(bytes);
    ref_model.model_cycle(!rst_n, slot, gen.time_now, req, beat, lport, bytes);

    @(negedge clk);
    ref_model.advance();
    gen.time_now = gen.time_now + TIME_W'(1 + rng.below(time_step_max));
    ref_model.check(slot_out, tel_out, events, rb_rsp, node_id, sink_ports);
  endtask

  task automatic reset_cycles(input int count);
    rst_n = 1'b0;
    repeat (count) step(gen.random_slot(60));
    rst_n = 1'b1;
  endtask

  function automatic rb_req_t write_req(input logic [15:0] addr, input logic [31:0] data);
    rb_req_t req;
    req.valid = 1'b1;
    req.write = 1'b1;
    req.addr  = addr;
    req.wdata = data;
    return req;
  endfunction

  function automatic rb_req_t read_req(input logic [15:0] addr);
    rb_req_t req;
    req.valid = 1'b1;
    req.write = 1'b0;
    req.addr  = addr;
    req.wdata = 32'(rng.next());
    return req;
  endfunction

  // Frames in flight read registers at several of their stages, so most
  // configuration changes are made with the unit empty.
  task automatic quiet_write(input logic [15:0] addr, input logic [31:0] data);
    repeat (TMD_LAT) step(gen.empty_slot());
    step(gen.empty_slot(), write_req(addr, data));
    repeat (2) step(gen.empty_slot());
  endtask

  // Directed tests
  // ===========================================================================
  task automatic test_registers();
    logic [31:0] value;
    logic [15:0] addresses[$];
    $display("tb_tmd: registers");

    // Reset values, read in the first cycle after reset
    addresses = '{
        A_NODE_ID,
        A_QAVG_K,
        A_UTIL_K,
        A_UTIL_INTERVAL,
        A_USER_CONT,
        A_REPORT_BITMAP,
        A_SINK_PORTS
    };
    for (int p = 0; p < NUM_LPORTS; p++) begin
      addresses.push_back(A_MTU0 + 16'(4 * p));
    end
    foreach (addresses[i]) begin
      reset_cycles(2);
      step(gen.empty_slot(), read_req(addresses[i]));
    end

    // Every register with random data, write then read at once
    for (int round = 0; round < 4; round++) begin
      foreach (addresses[i]) begin
        value = 32'(rng.next());
        if (round == 0) value = '1;
        step(gen.empty_slot(), write_req(addresses[i], value));
        step(gen.empty_slot(), read_req(addresses[i]));
      end
      foreach (addresses[i]) begin
        step(gen.empty_slot(), read_req(addresses[i]));
      end
    end

    // Back-to-back writes then reads
    foreach (addresses[i]) begin
      step(gen.empty_slot(), write_req(addresses[i], 32'(rng.next())));
    end
    foreach (addresses[i]) begin
      step(gen.empty_slot(), read_req(addresses[i]));
    end

    // Addresses that belong to nobody here
    foreach (addresses[i]) begin
      step(gen.empty_slot(), read_req(addresses[i] + 16'h2));
    end
    addresses = '{16'h041C, 16'h0440, 16'h04FC, 16'h0000, 16'h0500, 16'h1400, 16'h0C00};
    foreach (addresses[i]) begin
      step(gen.empty_slot(), read_req(addresses[i]));
      step(gen.empty_slot(), write_req(addresses[i], 32'(rng.next())));
    end
    repeat (3) step(gen.empty_slot());
  endtask

  task automatic default_config();
    quiet_write(A_NODE_ID, 32'hC0DE_0001);
    quiet_write(A_QAVG_K, 32'd3);
    quiet_write(A_UTIL_K, 32'd2);
    quiet_write(A_UTIL_INTERVAL, 32'd50);
    quiet_write(A_USER_CONT, 32'(rng.below(64)));
    quiet_write(A_REPORT_BITMAP, 32'hFFC0);
    quiet_write(A_SINK_PORTS, 32'(rng.below(256)));
    for (int p = 0; p < NUM_LPORTS; p++) begin
      quiet_write(A_MTU0 + 16'(4 * p), 32'(1000 + 1000 * p + rng.below(100)));
    end
  endtask

  task automatic test_bitmaps();
    hp_slot_t slot;
    $display("tb_tmd: bitmaps");
    for (int b = 0; b < 16; b++) begin
      repeat (3) step(gen.clean_frame(16'h1 << b));
      slot = gen.random_frame(0);
      slot.meta.tel1[31:16] = 16'h1 << b;
      step(slot);
    end
    repeat (4) step(gen.clean_frame(16'h0000));
    repeat (4) step(gen.clean_frame(16'hFFFF));
    repeat (4) step(gen.clean_frame(16'hFFC0));
    repeat (4) step(gen.clean_frame(16'h003F));
    repeat (200) step(gen.clean_frame(16'(rng.next())));

    // The report bitmap for frames without a processed block
    for (int b = 0; b < 16; b++) begin
      quiet_write(A_REPORT_BITMAP, 32'h1 << b);
      repeat (3) step(gen.random_frame(0));
    end
    quiet_write(A_REPORT_BITMAP, 32'h0);
    repeat (3) step(gen.random_frame(0));
    quiet_write(A_REPORT_BITMAP, 32'hFFFF);
    repeat (3) step(gen.random_frame(0));

    // User word from every container
    for (int c = 0; c < NUM_CONT; c += 9) begin
      quiet_write(A_USER_CONT, 32'(c));
      repeat (2) step(gen.clean_frame(16'h0040));
    end
    quiet_write(A_USER_CONT, 32'd63);
    repeat (2) step(gen.clean_frame(16'h0040));
  endtask

  task automatic test_decisions();
    hp_slot_t slot;
    int       n;
    $display("tb_tmd: hop counts, mismatch, MTU and shim length");

    // Remaining hop count 0, 1 and 255
    for (int r = 0; r < 3; r++) begin
      repeat (4) begin
        slot = gen.clean_frame(gen.random_bitmap());
        slot.meta.tel0[7:0] = (r == 0) ? 8'd0 : (r == 1) ? 8'd1 : 8'd255;
        step(slot);
      end
    end

    // hop_ml that disagrees with the bitmap, also with rhc 0
    repeat (20) begin
      slot = gen.clean_frame(gen.random_bitmap());
      n = bitmap_words(slot.meta.tel1[31:16]);
      slot.meta.tel0[12:8] = 5'(n + 1 + rng.below(31));
      if (rng.chance(50)) slot.meta.tel0[7:0] = 8'd0;
      step(slot);
    end

    // MTU met exactly and passed by one byte, on every port
    for (int p = 0; p < NUM_LPORTS; p++) begin
      for (int delta = -1; delta <= 1; delta++) begin
        slot = gen.clean_frame(gen.random_bitmap());
        n = bitmap_words(slot.meta.tel1[31:16]);
        slot.meta.sb.eg_port = {13'(rng.next()), 3'(p)};
        slot.meta.frame_len = LEN_W'(ref_model.cfg_po.mtu[p] - 4 * n + delta);
        step(slot);
      end
    end

    // Jumbo frame at an MTU of 9216
    quiet_write(A_MTU0 + 16'h8, 32'd9216);
    for (int delta = -1; delta <= 1; delta++) begin
      slot = gen.clean_frame(16'hFFFF);
      slot.meta.sb.eg_port[2:0] = 3'd2;
      slot.meta.frame_len = LEN_W'(9216 - 48 + delta);
      step(slot);
    end

    // Unknown length takes the MTU case on every port, even at the largest
    // MTU and with a bitmap that gives no word, after a hop count of 0 or a
    // mismatch
    for (int p = 0; p < NUM_LPORTS; p++) begin
      quiet_write(A_MTU0 + 16'(4 * p), (p % 2 == 0) ? 32'h3FFF : 32'(ref_model.cfg_po.mtu[p]));
      for (int kind = 0; kind < 5; kind++) begin
        slot = gen.clean_frame((kind == 1) ? 16'h0000 : gen.random_bitmap());
        n = bitmap_words(slot.meta.tel1[31:16]);
        slot.meta.sb.eg_port[2:0] = 3'(p);
        slot.meta.len_unknown = 1'b1;
        slot.meta.len_from_ip = 1'b0;
        slot.meta.frame_len = (kind == 2) ? LEN_W'(60) : '0;
        if (kind == 3) slot.meta.tel0[7:0] = 8'd0;
        if (kind == 4) slot.meta.tel0[12:8] = 5'(n + 1);
        step(slot);
      end
    end
    default_config();

    // Shim length that just fits and one that overflows
    for (int extra = 0; extra <= 1; extra++) begin
      repeat (4) begin
        slot = gen.clean_frame(gen.random_bitmap());
        n = bitmap_words(slot.meta.tel1[31:16]);
        slot.meta.shim[23:16] = 8'(255 - n + extra);
        step(slot);
      end
    end

    // Skipped, disabled and unrecognized frames
    repeat (40) begin
      slot = gen.clean_frame(gen.random_bitmap());
      case (rng.below(
          6
      ))
        0: slot.meta.rx = 4'(1 << rng.below(4));
        1: slot.meta.prs.truncated = 1'b1;
        2: slot.meta.prs.parse_err = 1'b1;
        3: slot.ctrl.ins_disable = 1'b1;
        4: slot.meta.shim[31:28] = 4'd0;
        default: slot.meta.tel0[31:28] = 4'd2;
      endcase
      step(slot);
    end
  endtask

  task automatic test_sink();
    hp_slot_t slot;
    $display("tb_tmd: sink decision");

    // Block lengths 0 to 5, then up to 255, ending before, at and past the
    // length
    for (int length = 0; length <= 255; length += (length < 5) ? 1 : 50) begin
      for (int delta = -2; delta <= 2; delta++) begin
        step(gen.sink_frame(length, delta));
      end
    end

    // Unknown length, whatever the length field says
    repeat (8) begin
      slot = gen.sink_frame(3 + int'(rng.below(20)), -int'(rng.below(3)));
      slot.meta.len_unknown = 1'b1;
      slot.meta.frame_len = rng.chance(50) ? '0 : slot.meta.frame_len;
      step(slot);
    end

    // The transit checks do not apply: hop_ml mismatch, rhc 0, past the MTU
    // and a full shim length
    repeat (8) begin
      slot = gen.sink_frame(3 + int'(rng.below(60)), -int'(rng.below(2)));
      case (rng.below(
          4
      ))
        0: slot.meta.tel0[12:8] = 5'(bitmap_words(slot.meta.tel1[31:16]) + 1);
        1: slot.meta.tel0[7:0] = 8'd0;
        2: slot.meta.frame_len = LEN_W'(ref_model.cfg_po.mtu[slot.meta.sb.eg_port[2:0]]);
        default: slot.meta.shim[23:16] = 8'd255;
      endcase
      step(slot);
    end

    // Sink bit on frames that are not processed for telemetry
    repeat (20) begin
      slot = gen.sink_frame(3 + int'(rng.below(20)), 0);
      case (rng.below(
          5
      ))
        0: slot.meta.rx = 4'(1 << rng.below(4));
        1: slot.meta.prs.truncated = 1'b1;
        2: slot.ctrl.ins_disable = 1'b1;
        3: slot.meta.shim[31:28] = 4'd0;
        default: slot.meta.prs.shim_found = 1'b0;
      endcase
      step(slot);
    end

    // Back to back, mixed with transit frames, and SINK_PORTS changes
    repeat (200) begin
      if (rng.chance(10)) begin
        step(gen.random_slot(90), write_req(A_SINK_PORTS, 32'(rng.next())));
      end else if (rng.chance(50)) begin
        step(gen.sink_frame(int'(rng.below(40)), int'(rng.below(5)) - 2));
      end else begin
        step(gen.clean_frame(gen.random_bitmap()));
      end
    end
  endtask

  task automatic test_time();
    hp_slot_t slot;
    $display("tb_tmd: timestamps and latency");

    // Across the 2^48 wrap, with the upper time bits set
    gen.time_now = {16'hA5A5, 48'hFFFF_FFFF_FFF0};
    repeat (40) begin
      slot = gen.clean_frame(16'hFFFF);
      slot.meta.sb.ig_ts = TS_W'(48'hFFFF_FFFF_FF00 + rng.below(256));
      step(slot);
    end

    // Latency at the 32-bit saturation
    for (int offset = -3; offset <= 3; offset++) begin
      slot = gen.clean_frame(16'h2000);
      slot.meta.sb.ig_ts = TS_W'((longint'(gen.time_now) - (longint'(LAT_MAX) + longint'(offset))) & TS_MASK);
      step(slot);
    end

    // Differences with one high bit set
    for (int b = 31; b < TS_W; b++) begin
      slot = gen.clean_frame(16'h2000);
      slot.meta.sb.ig_ts =
          TS_W'((longint'(gen.time_now) - (64'd1 << b) - longint'(rng.below(3))) & TS_MASK);
      step(slot);
    end

    // Ingress timestamp in the future reads as a large latency
    repeat (4) begin
      slot = gen.clean_frame(16'h2000);
      slot.meta.sb.ig_ts = TS_W'((longint'(gen.time_now) + 1 + longint'(rng.below(4))) & TS_MASK);
      step(slot);
    end

    // Large time steps
    time_step_max = 1 << 30;
    repeat (100) step(gen.random_slot(80));
    time_step_max = 3;
  endtask

  task automatic test_queues();
    hp_slot_t slot;
    int       qid;
    $display("tb_tmd: queue averages");

    // Depths at 2^20 on every queue
    for (int q = 0; q < NUM_QUEUES; q++) begin
      slot = gen.clean_frame(16'h1280);
      slot.meta.sb.qid = QID_W'(q);
      slot.meta.sb.deq_depth = DEPTH_W'(DEPTH_MAX);
      slot.meta.sb.enq_depth = DEPTH_W'(DEPTH_MAX);
      step(slot);
    end

    // Back-to-back frames on one queue for every weight, with gaps
    for (int k = 0; k < 16; k++) begin
      quiet_write(A_QAVG_K, 32'(k));
      qid = int'(rng.below(NUM_QUEUES));
      for (int gap = 0; gap < 4; gap++) begin
        repeat (12) begin
          slot = gen.random_frame(60);
          slot.meta.sb.qid = QID_W'(qid);
          step(slot);
          repeat (gap) step(gen.random_slot(0));
        end
      end
    end

    // Two queues interleaved, and a skipped frame between updates
    quiet_write(A_QAVG_K, 32'd1);
    repeat (200) begin
      slot = gen.random_frame(50);
      slot.meta.sb.qid = QID_W'(rng.chance(50) ? 5 : 6);
      step(slot);
    end

    // Long runs towards a steady depth
    for (int k = 0; k < 16; k += 5) begin
      quiet_write(A_QAVG_K, 32'(k));
      repeat (3000) begin
        slot = gen.random_frame(50);
        slot.meta.rx = '0;
        slot.meta.sb.qid = QID_W'(rng.below(3));
        slot.meta.sb.deq_depth = DEPTH_W'(DEPTH_MAX - 1000 + rng.below(1001));
        step(slot);
      end
      repeat (1000) begin
        slot = gen.random_frame(50);
        slot.meta.sb.qid = QID_W'(rng.below(3));
        slot.meta.sb.deq_depth = DEPTH_W'(rng.below(3));
        step(slot);
      end
    end
  endtask

  task automatic test_utilization();
    int intervals[6];
    $display("tb_tmd: utilization");

    // The first interval after reset has the reset length, whatever is
    // written meanwhile
    reset_cycles(2);
    step(gen.random_slot(90), write_req(A_UTIL_INTERVAL, 32'd1));
    step(gen.random_slot(90), write_req(A_REPORT_BITMAP, 32'h0100));
    tx_pct = 100;
    repeat (UTIL_INTERVAL_RESET - 16) step(gen.random_slot(10));
    repeat (32) step(gen.random_slot(100));

    // Short intervals with frames in most cycles
    intervals = '{1, 0, 2, 3, 7, 64};
    for (int choice = 0; choice < 6; choice++) begin
      tx_pct = 30 + int'(rng.below(71));
      step(gen.random_slot(100), write_req(A_UTIL_INTERVAL, 32'(intervals[choice])));
      repeat (8) begin
        step(gen.random_slot(100), write_req(A_UTIL_K, 32'(rng.below(16))));
        repeat (50) step(gen.random_slot(90));
      end
    end

    // Interval and weight changes in mid-interval under traffic
    repeat (60) begin
      tx_pct = int'(rng.below(101));
      if (rng.chance(50)) begin
        step(gen.random_slot(90), write_req(A_UTIL_INTERVAL, 32'(rng.below(40))));
      end else begin
        step(gen.random_slot(90), write_req(A_UTIL_K, 32'(rng.below(16))));
      end
      repeat (rng.below(120)) step(gen.random_slot(90));
    end

    // A long interval at full rate, then the reset value
    tx_pct = 100;
    step(gen.random_slot(90), write_req(A_UTIL_INTERVAL, 32'd5000));
    step(gen.random_slot(90), write_req(A_UTIL_K, 32'd0));
    repeat (16000) step(gen.random_slot(20));
    step(gen.random_slot(90), write_req(A_UTIL_INTERVAL, 32'(UTIL_INTERVAL_RESET)));
    repeat (70000) step(gen.random_slot(5));
    tx_pct = 50;
  endtask

  task automatic test_reset_traffic();
    $display("tb_tmd: reset in mid-traffic");
    repeat (10) begin
      repeat (5 + rng.below(30)) step(gen.random_slot(90));
      // A write still pending when reset arrives is lost
      step(gen.random_slot(90), write_req(A_NODE_ID, 32'(rng.next())));
      reset_cycles(1 + int'(rng.below(3)));
      // Frame and register read in the first cycle after reset
      step(gen.clean_frame(16'hFFFF), read_req(A_UTIL_INTERVAL));
      step(gen.random_slot(90), read_req(A_MTU0));
      default_config();
    end
  endtask

  task automatic test_random(input int count);
    $display("tb_tmd: random mix");
    // Start shortly before the 48-bit time wraps
    gen.time_now = {16'(rng.next()), 48'hFFFF_FFFF_FFFF - 48'(rng.below(20_000))};
    for (int i = 0; i < count; i++) begin
      if (rng.chance(1)) begin
        case (rng.below(
            7
        ))
          0: quiet_write(A_QAVG_K, 32'(rng.below(16)));
          1: quiet_write(A_MTU0 + 16'(4 * rng.below(8)), 32'(60 + rng.below(9157)));
          2: quiet_write(A_REPORT_BITMAP, 32'(gen.random_bitmap()));
          3: quiet_write(A_USER_CONT, 32'(rng.below(64)));
          4: step(gen.random_slot(80), write_req(A_SINK_PORTS, 32'(rng.next())));
          5: quiet_write(A_NODE_ID, 32'(rng.next()));
          default: step(gen.random_slot(80), write_req(A_UTIL_INTERVAL, 32'(rng.below(300))));
        endcase
      end
      if (rng.chance(1)) begin
        tx_pct = int'(rng.below(101));
      end
      step(gen.random_slot(rng.chance(50) ? 95 : 60));
    end
  endtask

  // ===========================================================================
  // Sequence and verdict
  // ===========================================================================
  initial begin
    string phase;
    int    random_count;
    bit    directed;

    rng = new(mi_tb_pkg::run_seed());
    ref_model = new();
    gen = new(mi_tb_pkg::run_seed() + 64'd7919, ref_model.cfg_po);
    if (!$value$plusargs("phase=%s", phase)) begin
      phase = "all";
    end
    if (!$value$plusargs("random_count=%d", random_count)) begin
      random_count = 100_000;
    end
    directed      = (phase == "all" || phase == "directed");
    time_step_max = 3;
    tx_pct        = 50;
    rst_n         = 1'b0;
    slot_in       = '0;
    rb_req        = '0;
    tx_beat       = 1'b0;
    @(negedge clk);
    reset_cycles(8);

    if (directed) begin
      test_registers();
      default_config();
      test_bitmaps();
      test_decisions();
      test_sink();
      test_time();
      test_queues();
      test_utilization();
      test_reset_traffic();
    end
    if (phase == "all" || phase == "random") begin
      default_config();
      test_random(random_count);
    end
    repeat (2 * TMD_LAT) step(gen.empty_slot());
    ref_model.summary();

    // Every planned case must have been reached
    if (ref_model.n_inserted == 0 || ref_model.n_hop == 0 || ref_model.n_mtu == 0 ||
        ref_model.n_mismatch == 0 || ref_model.n_skipped == 0 || ref_model.n_latency_sat == 0 ||
        ref_model.n_wrap == 0 || ref_model.n_same_queue_b2b == 0 ||
        ref_model.n_util_nonzero == 0 || ref_model.n_util_read == 0 ||
        ref_model.n_mtu_exact == 0 || ref_model.n_mtu_plus_one == 0 ||
        ref_model.n_shim_overflow == 0 || ref_model.n_twelve_words == 0 ||
        ref_model.n_len_unknown == 0 || ref_model.n_sink == 0 || ref_model.n_sink_err == 0 ||
        ref_model.n_sink_at_length == 0 || ref_model.n_sink_past_length == 0 ||
        ref_model.n_sink_unknown == 0) begin
      ref_model.error("a planned case was never reached");
    end
    if (directed && (ref_model.n_reg_reads == 0 || ref_model.n_no_words == 0 ||
                     ref_model.n_sink_short == 0)) begin
      ref_model.error("no register read, zero-word insertion or short sink block was checked");
    end

    if (ref_model.errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("ERROR %0d mismatches", ref_model.errors);
    end
    $finish;
  end

endmodule
