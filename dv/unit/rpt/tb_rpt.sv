// =============================================================================
// tb_rpt.sv : unit testbench of the report generator
// =============================================================================

module tb_rpt;

  import mi_pkg::*;
  import mi_tb_pkg::*;
  import mi_rpt_ref_pkg::*;

  `include "mi_model_dpi.svh"
  `include "mi_model_rpt_dpi.svh"

  localparam int CYCLE_PS = 2778;
  // Bucket timing of microarchitecture section 6.6
  localparam int REQUEST_LAG = 4;
  localparam int WRITE_LAG = 2;

  // Requests whose clone beats are still due, as the deparser can have them
  localparam int LONG_LIMIT = 4;

  // Outcome codes of the model
  localparam int OUTCOME_SENT = 0;
  localparam int OUTCOME_TOKEN = 1;
  localparam int OUTCOME_FULL = 2;
  localparam int OUTCOME_OFF = 3;

  // Counter addresses of RPT_SENT and the three drop causes, in outcome order
  localparam logic [15:0] COUNTER_ADDR[4] = '{16'h0838, 16'h083C, 16'h0840, 16'h0844};

  // ===========================================================================
  // Clock, watchdog and DUT
  // ===========================================================================
  logic                       clk;
  logic                       rst_n;
  logic          [TIME_W-1:0] time_ns;
  logic                       req_valid;
  rpt_req_t                   req;
  logic                       beat_valid;
  logic          [DATA_W-1:0] beat_data;
  logic                       r_tvalid;
  logic                       r_tready;
  logic          [DATA_W-1:0] r_tdata;
  logic          [KEEP_W-1:0] r_tkeep;
  logic                       r_tlast;
  logic                       r_sof;
  logic          [       1:0] r_collector;
  logic                       rpt_enable;
  logic          [      31:0] node_id;
  rb_req_t                    rb_req;
  rb_rsp_t                    rb_rsp;
  frame_events_t              events;

  int unsigned                cycle;
  int unsigned                cycle_limit;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    if (cycle > cycle_limit) begin
      $fatal(1, "watchdog: no completion after %0d cycles", cycle);
    end
  end

  mi_rpt u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_time_ns    (time_ns),
      .i_req_valid  (req_valid),
      .i_req        (req),
      .i_beat_valid (beat_valid),
      .i_beat       (beat_data),
      .o_r_tvalid   (r_tvalid),
      .i_r_tready   (r_tready),
      .o_r_tdata    (r_tdata),
      .o_r_tkeep    (r_tkeep),
      .o_r_tlast    (r_tlast),
      .o_r_sof      (r_sof),
      .o_r_collector(r_collector),
      .i_rpt_enable (rpt_enable),
      .i_node_id    (node_id),
      .i_rb_req     (rb_req),
      .o_rb_rsp     (rb_rsp),
      .o_events     (events)
  );

  // ===========================================================================
  // State
  // ===========================================================================
  typedef struct {
    bit      ack;
    bit      check_data;
    rb_req_t req;
  } response_t;

  typedef struct {
    rpt_req_t        req;
    bytes_t          clone;
    bit              enable;
    logic [31:0]     node_id;
    longint unsigned now_ns;
    longint unsigned cap_ns;
  } pending_t;

  mi_tb_random            rng;
  string                  mode;
  int unsigned            errors;
  longint unsigned        time_ps;

  // Templates and sequence numbers for the second reference
  template_t              templates[NUM_COLLECTORS];
  logic            [31:0] seq_model[NUM_COLLECTORS];

  // Clone beats past the window, in request order, each with the cycle of
  // its request and a flag on the last beat of a request
  typedef struct {
    logic [DATA_W-1:0] data;
    int unsigned       after;
    bit                last;
  } clone_beat_t;

  clone_beat_t                  stream_beats        [                $];
  int unsigned                  long_pending;

  // Traffic shape of the running phase
  int unsigned                  req_pct;
  int unsigned                  beat_pct;
  int unsigned                  max_beats;
  int unsigned                  ready_pct;
  logic            [       3:0] collector_mask;
  bit                           round_robin;
  int unsigned                  next_collector;
  bit                           strict;
  bit                           force_length;
  int unsigned                  forced_words;
  int unsigned                  forced_clone;

  // Requests waiting for their outcome, reports waiting on the stream
  pending_t                     pending             [                $];
  bytes_t                       expected_reports    [                $];
  int unsigned                  expected_collector  [                $];
  bytes_t                       receiving;
  bit                           in_report;
  int unsigned                  receiving_collector;

  // Register accesses
  rb_req_t                      rb_todo             [                $];
  response_t                    rb_expect           [                $];
  bit                           rb_pending;
  response_t                    rb_current;

  // A register write reaches the model after the cycle in which it takes
  // effect, so that a request of that cycle still sees the old value
  bit                           model_write_due;
  rb_req_t                      model_write;
  longint unsigned              model_write_ns;
  longint unsigned              model_write_cap_ns;

  // Stream protocol memory
  bit                           stalled;
  logic            [DATA_W-1:0] stalled_data;
  logic            [KEEP_W-1:0] stalled_keep;
  logic            [       3:0] stalled_flags;

  // Outcome counts of the phase and in all
  int unsigned                  sent                [   NUM_COLLECTORS];
  int unsigned                  sent_beats          [   NUM_COLLECTORS];
  int unsigned                  beats_seen          [RPT_MAX_BEATS + 1];
  int unsigned                  dropped_token       [   NUM_COLLECTORS];
  int unsigned                  dropped_full;
  int unsigned                  dropped_off;
  int                           first_full_sent;
  int unsigned                  reports_checked;
  int unsigned                  total_requests;
  int unsigned                  model_mismatches;

  // Outcomes since the last reset, by model outcome code
  int unsigned                  outcome_total       [                4];

  // ===========================================================================
  // Requests
  // ===========================================================================
  function automatic int unsigned beats_of(input int unsigned words, input int unsigned clone);
    return (58 + 4 * words + clone + BEAT_BYTES - 1) / BEAT_BYTES;
  endfunction

  // Clone length of a random request. Lengths past the window need beats on
  // the clone stream and are drawn only while few requests wait for theirs.
  function automatic int unsigned random_clone(input int unsigned words);
    bit long_ok;
    int target;
    long_ok = long_pending < LONG_LIMIT;
    case (rng.below(
        10
    ))
      0: return 128;
      1: return 60 + rng.below(10);
      2: return 1 + rng.below(4);
      3: return 129 + rng.below(128);
      4, 5: return long_ok ? 257 + rng.below(RPT_CLONE_MAX - 256) : 1 + rng.below(256);
      6: return long_ok ? RPT_CLONE_MAX : 256;
      7: begin
        // A report that ends at, or one byte past or short of, a beat edge
        target = BEAT_BYTES * (1 + rng.below(RPT_MAX_BEATS)) - 58 - 4 * words + rng.below(3) - 1;
        if (target < 1 || target > RPT_CLONE_MAX || (target > WIN_BYTES && !long_ok)) begin
          return 1 + rng.below(WIN_BYTES);
        end
        return target;
      end
      default: return 1 + rng.below(128);
    endcase
  endfunction

  function automatic rpt_req_t random_request(input int unsigned collector);
    rpt_req_t r;
    logic [$bits(rpt_req_t)-1:0] raw;
    logic [63:0] chunk;
    chunk = '0;
    for (int i = 0; i < $bits(rpt_req_t); i++) begin
      if (i % 64 == 0) begin
        chunk = rng.next();
      end
      raw[i] = chunk[i%64];
    end
    // The window keeps the frame bytes past the clone length
    r = rpt_req_t'(raw);
    r.collector = 2'(collector);
    case (rng.below(
        5
    ))
      0: r.md_words = 4'd12;
      1: r.md_words = 4'd0;
      default: r.md_words = 4'(rng.below(13));
    endcase
    r.clone_bytes = CLONE_BYTES_W'(random_clone(int'(r.md_words)));
    for (
        int tries = 0;
        tries < 8 && beats_of(int'(r.md_words), int'(r.clone_bytes)) > max_beats;
        tries++
    ) begin
      r.clone_bytes = CLONE_BYTES_W'(random_clone(int'(r.md_words)));
    end
    if (beats_of(int'(r.md_words), int'(r.clone_bytes)) > max_beats) begin
      r.md_words = '0;
      r.clone_bytes = CLONE_BYTES_W'(1);
    end
    if (force_length) begin
      r.md_words = 4'(forced_words);
      r.clone_bytes = CLONE_BYTES_W'(forced_clone);
    end
    return r;
  endfunction

  // The clone as received: the window, then frame beats 2 on, which are
  // queued for the clone stream
  function automatic bytes_t clone_of(input rpt_req_t r);
    bytes_t              clone;
    int                  length;
    int                  frame_beats;
    logic   [DATA_W-1:0] data;
    length = int'(r.clone_bytes);
    frame_beats = (length + BEAT_BYTES - 1) / BEAT_BYTES;
    clone = {};
    for (int b = 0; b < length && b < WIN_BYTES; b++) begin
      clone.push_back(r.clone[8*b+:8]);
    end
    for (int k = WIN_BEATS; k < frame_beats; k++) begin
      for (int w = 0; w < DATA_W / 64; w++) begin
        data[64*w+:64] = rng.next();
      end
      for (int b = 0; b < BEAT_BYTES && clone.size() < length; b++) begin
        clone.push_back(data[8*b+:8]);
      end
      stream_beats.push_back('{data: data, after: cycle, last: k == frame_beats - 1});
    end
    if (frame_beats > WIN_BEATS) begin
      long_pending++;
    end
    return clone;
  endfunction

  function automatic int unsigned pick_collector();
    int unsigned c;
    if (round_robin) begin
      do begin
        c = next_collector;
        next_collector = (next_collector + 1) % NUM_COLLECTORS;
      end while (!collector_mask[c]);
      return c;
    end
    do begin
      c = rng.below(NUM_COLLECTORS);
    end while (!collector_mask[c]);
    return c;
  endfunction

  // ===========================================================================
  // Outcomes
  // ===========================================================================
  // The request as the model takes it. The model goes on from the unit's
  // outcome, so that a wrong outcome is reported once and does not shift the
  // sequence numbers of every later report.
  function automatic int model_request(input pending_t p, input bit full, input int follow);
    int unsigned md[12];
    int unsigned clone[32];
    for (int w = 0; w < 12; w++) begin
      md[w] = p.req.md[w];
    end
    for (int k = 0; k * BEAT_BYTES < p.clone.size(); k++) begin
      for (int w = 0; w < 32; w++) begin
        clone[w] = 0;
      end
      for (int b = 0; b < BEAT_BYTES && k * BEAT_BYTES + b < p.clone.size(); b++) begin
        clone[b/4][8*(b%4)+:8] = p.clone[k*BEAT_BYTES+b];
      end
      if (k > 0) begin
        mi_dpi_rpt_clone_beat(k, clone);
      end
    end
    for (int w = 0; w < 32; w++) begin
      clone[w] = 0;
    end
    for (int b = 0; b < BEAT_BYTES && b < p.clone.size(); b++) begin
      clone[b/4][8*(b%4)+:8] = p.clone[b];
    end
    void'(mi_dpi_reg_write(32'h0008, {30'h0, p.enable, 1'b0}, 32'hF));
    void'(mi_dpi_reg_write(32'h0400, p.node_id, 32'hF));
    return mi_dpi_rpt_request(
        int'(p.req.collector),
        32'(p.req.reasons),
        int'(p.req.md_words),
        md,
        int'(p.req.clone_bytes),
        clone,
        32'(p.req.sb.qid),
        32'(p.req.frame_len),
        p.now_ns,
        p.cap_ns,
        int'(full),
        follow
    );
  endfunction

  task automatic take_outcome();
    pending_t p;
    int       count;
    int       c;
    int       outcome;
    int       expected;
    bytes_t   frame;
    bytes_t   second;
    count = int'(events.rpt_sent) + int'(events.rpt_drop_off) + int'(events.rpt_drop_token) +
        int'(events.rpt_drop_full);
    if (count == 0) begin
      return;
    end
    if (count > 1 || pending.size() == 0) begin
      $display("ERROR cycle %0d: %0d outcomes for %0d waiting requests", cycle, count,
               pending.size());
      errors++;
      return;
    end
    p = pending.pop_front();
    c = int'(p.req.collector);
    outcome = events.rpt_sent ? OUTCOME_SENT : events.rpt_drop_token ? OUTCOME_TOKEN :
        events.rpt_drop_full ? OUTCOME_FULL : OUTCOME_OFF;
    expected = model_request(p, events.rpt_drop_full, outcome);
    outcome_total[outcome]++;
    if (outcome != expected) begin
      $display("ERROR cycle %0d: collector %0d outcome %0d, model %0d (%0d reports held)", cycle,
               c, outcome, expected, mi_dpi_rpt_held());
      errors++;
      model_mismatches++;
    end
    if (events.rpt_sent) begin
      sent[c]++;
      frame = {};
      for (int i = 0; i < mi_dpi_rpt_req_len(); i++) begin
        frame.push_back(8'(mi_dpi_rpt_req_byte(i)));
      end
      second = report(p.req, p.clone, seq_model[c], p.node_id, templates[c]);
      if (frame != second) begin
        $display("ERROR cycle %0d: model and second reference disagree on a report", cycle);
        errors++;
      end
      sent_beats[c] += beats_of(int'(p.req.md_words), int'(p.req.clone_bytes));
      expected_reports.push_back(frame);
      expected_collector.push_back(c);
      seq_model[c]++;
    end
    if (events.rpt_drop_token) begin
      dropped_token[c]++;
    end
    if (events.rpt_drop_full) begin
      if (first_full_sent < 0) begin
        first_full_sent = int'(sent[0] + sent[1] + sent[2] + sent[3]);
      end
      dropped_full++;
    end
    if (events.rpt_drop_off) begin
      dropped_off++;
    end
    if (strict && !events.rpt_sent) begin
      $display("ERROR cycle %0d: report of collector %0d dropped below the limits", cycle, c);
      errors++;
    end
  endtask

  // ===========================================================================
  // Report stream
  // ===========================================================================
  task automatic check_report();
    bytes_t want;
    if (expected_reports.size() == 0) begin
      $display("ERROR cycle %0d: report of %0d bytes that was never sent", cycle, receiving.size());
      errors++;
      return;
    end
    want = expected_reports.pop_front();
    reports_checked++;
    if (receiving_collector != expected_collector.pop_front()) begin
      $display("ERROR cycle %0d: report on collector %0d, expected another", cycle,
               receiving_collector);
      errors++;
    end
    if (receiving.size() != want.size()) begin
      $display("ERROR cycle %0d: report of %0d bytes, expected %0d", cycle, receiving.size(),
               want.size());
      errors++;
      return;
    end
    foreach (want[i]) begin
      if (receiving[i] != want[i]) begin
        $display("ERROR cycle %0d: report byte %0d is %h, expected %h", cycle, i, receiving[i],
                 want[i]);
        errors++;
        return;
      end
    end
    // The IPv4 header as received sums to all ones
    if (ones_sum(receiving, 14, 20) != 16'hFFFF) begin
      $display("ERROR cycle %0d: IPv4 header checksum does not verify", cycle);
      errors++;
    end
    if ((int'(receiving[16]) << 8 | int'(receiving[17])) != receiving.size() - 14 ||
        (int'(receiving[38]) << 8 | int'(receiving[39])) != receiving.size() - 34 ||
        receiving[40] != 0 || receiving[41] != 0) begin
      $display("ERROR cycle %0d: IPv4 or UDP length does not match the report", cycle);
      errors++;
    end
  endtask

  // A beat is taken at the edge that ends the cycle in which valid and ready
  // are both high
  task automatic watch_stream();
    int unsigned bytes;
    if (stalled) begin
      if (!r_tvalid || r_tdata !== stalled_data || r_tkeep !== stalled_keep ||
          {r_tlast, r_sof, r_collector} !== stalled_flags) begin
        $display("ERROR cycle %0d: report beat changed or withdrawn under backpressure", cycle);
        errors++;
      end
    end
    stalled = r_tvalid && !r_tready;
    stalled_data = r_tdata;
    stalled_keep = r_tkeep;
    stalled_flags = {r_tlast, r_sof, r_collector};
    if (!(r_tvalid && r_tready)) begin
      return;
    end
    if (r_sof == in_report) begin
      $display("ERROR cycle %0d: start of report %b inside a report %b", cycle, r_sof, in_report);
      errors++;
    end
    if (r_sof) begin
      receiving = {};
      receiving_collector = 32'(r_collector);
    end
    bytes = 0;
    for (int i = 0; i < KEEP_W; i++) begin
      bytes += r_tkeep[i];
    end
    if ((KEEP_W + 1)'(r_tkeep) !== ((KEEP_W + 1)'(1) << bytes) - 1 || bytes == 0 ||
        (!r_tlast && bytes != KEEP_W)) begin
      $display("ERROR cycle %0d: malformed report keep %h", cycle, r_tkeep);
      errors++;
    end
    for (int i = 0; i < bytes; i++) begin
      receiving.push_back(r_tdata[8*i+:8]);
    end
    in_report = !r_tlast;
    if (r_tlast) begin
      mi_dpi_rpt_left();
    end else begin
      mi_dpi_rpt_beat_left();
    end
    if (receiving.size() > RPT_MAX_BEATS * BEAT_BYTES) begin
      $display("ERROR cycle %0d: report longer than %0d beats", cycle, RPT_MAX_BEATS);
      errors++;
    end
    if (r_tlast) begin
      beats_seen[(receiving.size()+BEAT_BYTES-1)/BEAT_BYTES]++;
      check_report();
    end
  endtask

  // ===========================================================================
  // Cycle
  // ===========================================================================
  // Time of the given number of cycles before this one
  function automatic longint unsigned time_back_ns(input int unsigned cycles);
    return (time_ps - 64'(cycles) * 64'(CYCLE_PS)) / 1000;
  endfunction

  task automatic cycle_step(input bit allow_request);
    int unsigned c;
    @(negedge clk);
    cycle++;

    // Results of the cycle that just ended
    take_outcome();
    if (model_write_due) begin
      void'(mi_dpi_rpt_write(
          32'(model_write.addr), model_write.wdata, model_write_ns, model_write_cap_ns
      ));
      model_write_due = 1'b0;
    end
    if (rb_pending) begin
      check_response();
    end

    // Inputs of this cycle
    time_ps += 64'(CYCLE_PS);
    time_ns = TIME_W'(time_ps / 1000);
    if (rb_pending && rb_current.req.write) begin
      model_write_due = 1'b1;
      model_write = rb_current.req;
      // The write was on the bus in the cycle before this one
      model_write_ns = time_back_ns(WRITE_LAG + 1);
      model_write_cap_ns = time_back_ns(WRITE_LAG + 2);
    end
    r_tready   = rng.chance(ready_pct);

    // Clone beats come in order, each after its request, and may pass later
    // requests
    beat_valid = 1'b0;
    if (stream_beats.size() > 0 && stream_beats[0].after < cycle && rng.chance(beat_pct)) begin
      beat_valid = 1'b1;
      beat_data  = stream_beats[0].data;
      if (stream_beats[0].last) begin
        long_pending--;
      end
      void'(stream_beats.pop_front());
    end

    req_valid = 1'b0;
    if (allow_request && rng.chance(req_pct)) begin
      c = pick_collector();
      req_valid = 1'b1;
      req = random_request(c);
      pending.push_back('{req: req, clone: clone_of(req), enable: rpt_enable, node_id: node_id,
                        now_ns: time_back_ns(REQUEST_LAG), cap_ns: time_back_ns(REQUEST_LAG + 1)
                        });
      total_requests++;
    end
    rb_pending = 1'b0;
    rb_req = '0;
    if (rb_todo.size() > 0) begin
      rb_req = rb_todo.pop_front();
      rb_current = rb_expect.pop_front();
      rb_pending = 1'b1;
    end
    watch_stream();
  endtask

  // The unit answers an address it owns, with the model's register value
  // for a read
  function automatic void check_response();
    int unsigned model_data;
    int          model_resp;
    bit          bad;
    model_data = 0;
    model_resp = 0;
    bad = rb_rsp.ack !== rb_current.ack || rb_rsp.err !== 1'b0;
    if (rb_current.check_data && rb_current.ack) begin
      model_resp = mi_dpi_reg_read(32'(rb_current.req.addr), model_data);
      bad = bad || model_resp != 0 || rb_rsp.rdata !== model_data;
    end
    if (!rb_current.ack) begin
      bad = bad || rb_rsp.rdata !== '0;
    end
    if (bad) begin
      $display(
          "ERROR cycle %0d: register %h response %b %b %h, expected %b %h (model response %0d)",
          cycle, rb_current.req.addr, rb_rsp.ack, rb_rsp.err, rb_rsp.rdata, rb_current.ack,
          model_data, model_resp);
      errors++;
    end
  endfunction

  task automatic run(input int unsigned cycles, input bit allow_request);
    repeat (cycles) cycle_step(allow_request);
  endtask

  // Runs without requests until every report has left and the queue of
  // register accesses is empty
  task automatic settle();
    int unsigned guard;
    guard = 0;
    while ((pending.size() > 0 || expected_reports.size() > 0 || in_report || rb_todo.size() > 0 ||
            rb_pending || stream_beats.size() > 0) && guard < 100000) begin
      cycle_step(1'b0);
      guard++;
    end
    run(4, 1'b0);
    if (guard >= 100000) begin
      $display("ERROR: reports or register accesses never completed");
      errors++;
    end
  endtask

  // ===========================================================================
  // Registers
  // ===========================================================================
  function automatic logic [15:0] collector_base(input int unsigned c);
    return 16'h0600 + 16'(64 * c);
  endfunction

  function automatic void reg_write(input logic [15:0] addr, input logic [31:0] data);
    rb_todo.push_back('{valid: 1'b1, write: 1'b1, addr: addr, wdata: data});
    rb_expect.push_back('{ack: 1'b1, check_data: 1'b0, req: rb_todo[$]});
  endfunction

  function automatic void reg_expect(input logic [15:0] addr);
    rb_todo.push_back('{valid: 1'b1, write: 1'b0, addr: addr, wdata: 32'h0});
    rb_expect.push_back('{ack: 1'b1, check_data: 1'b1, req: rb_todo[$]});
  endfunction

  function automatic void reg_none(input logic [15:0] addr);
    rb_todo.push_back('{valid: 1'b1, write: 1'b0, addr: addr, wdata: 32'h0});
    rb_expect.push_back('{ack: 1'b0, check_data: 1'b1, req: rb_todo[$]});
  endfunction

  // Template of an Ethernet, IPv4 and UDP header with random addresses
  function automatic void program_collector(input int unsigned c, input logic [31:0] rate,
                                            input logic [7:0] burst);
    for (int w = 0; w < TEMPLATE_WORDS; w++) begin
      templates[c][w] = 32'(rng.next());
    end
    templates[c][3][31:8] = 24'h08_0045;
    templates[c][5][7:0]  = 8'd17;
    for (int w = 0; w < TEMPLATE_WORDS; w++) begin
      reg_write(collector_base(c) + 16'(4 * w), templates[c][w]);
    end
    reg_write(collector_base(c) + 16'h2C, rate);
    reg_write(collector_base(c) + 16'h30, 32'(burst) | 32'hFFFF_FF00);
  endfunction

  function automatic void check_registers();
    for (int c = 0; c < NUM_COLLECTORS; c++) begin
      for (int w = 0; w < TEMPLATE_WORDS; w++) begin
        reg_expect(collector_base(c) + 16'(4 * w));
      end
      reg_expect(collector_base(c) + 16'h2C);
      reg_expect(collector_base(c) + 16'h30);
      reg_expect(collector_base(c) + 16'h34);
      reg_none(collector_base(c) + 16'h38);
      reg_none(collector_base(c) + 16'h3C);
    end
    reg_none(16'h0700);
    reg_none(16'h05FC);
  endfunction

  // The unit has no counters. The model counts each outcome it went on from,
  // so its counters must equal the unit's pulses counted here, and once the
  // stream is idle every report placed must have left.
  function automatic void check_counters(input bit idle);
    int unsigned value;
    for (int k = 0; k < 4; k++) begin
      if (mi_dpi_reg_read(32'(COUNTER_ADDR[k]), value) != 0 || value != outcome_total[k]) begin
        $display("ERROR: counter %h is %0d in the model, %0d pulses from the unit",
                 COUNTER_ADDR[k], value, outcome_total[k]);
        errors++;
      end
    end
    if (idle && mi_dpi_rpt_held() != 0) begin
      $display("ERROR: the model holds %0d reports that never left", mi_dpi_rpt_held());
      errors++;
    end
    if (mi_dpi_model_errors() != 0) begin
      $display("ERROR: %0d model consistency errors", mi_dpi_model_errors());
      errors++;
    end
  endfunction

  // ===========================================================================
  // Phases
  // ===========================================================================
  function automatic void clear_counts();
    for (int c = 0; c < NUM_COLLECTORS; c++) begin
      sent[c] = 0;
      sent_beats[c] = 0;
      dropped_token[c] = 0;
    end
    dropped_full = 0;
    dropped_off = 0;
    first_full_sent = -1;
  endfunction

  function automatic void shape(input int unsigned request, input int unsigned ready,
                                input logic [3:0] mask, input bit strict_outcome);
    req_pct = request;
    ready_pct = ready;
    collector_mask = mask;
    round_robin = 1'b0;
    strict = strict_outcome;
    beat_pct = 100;
    max_beats = RPT_MAX_BEATS;
  endfunction

  // Below every limit each report matches the reference, none is dropped
  task automatic exact_phase(input int unsigned cycles);
    for (int c = 0; c < NUM_COLLECTORS; c++) begin
      program_collector(c, 32'hFFFF_FFFF, 8'd255);
    end
    shape(0, 100, 4'hF, 1'b0);
    settle();
    run(400, 1'b0);
    // Below the FIFO limit too with clone beats at once, then clone beats
    // late and interleaved with later requests, where the FIFO may fill
    shape(5, 95, 4'hF, 1'b1);
    run(cycles / 2, 1'b1);
    for (int part = 0; part < 2; part++) begin
      shape(12, 90, 4'hF, 1'b0);
      beat_pct = 40 + 30 * part;
      run(cycles / 4, 1'b1);
    end
    shape(0, 100, 4'hF, 1'b0);
    settle();
    for (int b = 1; b <= RPT_MAX_BEATS; b++) begin
      if (beats_seen[b] == 0) begin
        $display("ERROR: no report of %0d beats was checked", b);
        errors++;
      end
    end
    node_id = 32'(rng.next());
    check_registers();
    settle();
  endtask

  // Output backpressure of every kind: reports still come out whole and in
  // order, and the requests are never held
  task automatic backpressure_phase(input int unsigned cycles);
    for (int c = 0; c < NUM_COLLECTORS; c++) begin
      program_collector(c, 32'h4000_0000 >> rng.below(4), 8'(RPT_MAX_BEATS + rng.below(53)));
    end
    settle();
    run(200, 1'b0);
    for (int part = 0; part < 8; part++) begin
      shape(10 + rng.below(60), 5 + rng.below(95), 4'(1 + rng.below(15)), 1'b0);
      beat_pct = 20 + rng.below(81);
      run(cycles / 8, 1'b1);
    end
    shape(0, 100, 4'hF, 1'b0);
    settle();
  endtask

  // Each cause of a drop on its own
  task automatic drop_phase();
    int unsigned fill;

    // Reports off
    for (int c = 0; c < NUM_COLLECTORS; c++) begin
      program_collector(c, 32'hFFFF_FFFF, 8'd255);
    end
    settle();
    run(300, 1'b0);
    clear_counts();
    rpt_enable = 1'b0;
    shape(50, 100, 4'hF, 1'b0);
    run(400, 1'b1);
    shape(0, 100, 4'hF, 1'b0);
    settle();
    rpt_enable = 1'b1;
    if (dropped_off == 0 || sent[0] + sent[1] + sent[2] + sent[3] != 0) begin
      $display("ERROR: reports disabled: %0d dropped, %0d sent", dropped_off,
               sent[0] + sent[1] + sent[2] + sent[3]);
      errors++;
    end

    // A bucket of 12 tokens with no refill: two reports of five beats, then
    // two of one beat
    reg_write(collector_base(2) + 16'h30, 32'd12);
    settle();
    run(50, 1'b0);
    reg_write(collector_base(2) + 16'h2C, 32'd0);
    settle();
    clear_counts();
    force_length = 1'b1;
    forced_words = 0;
    forced_clone = 542;
    shape(30, 100, 4'b0100, 1'b0);
    run(100, 1'b1);
    shape(0, 100, 4'hF, 1'b0);
    settle();
    if (sent[2] != 2 || sent_beats[2] != 10 || dropped_token[2] == 0) begin
      $display("ERROR: bucket of 12 tokens sent %0d reports of 5 beats and dropped %0d", sent[2],
               dropped_token[2]);
      errors++;
    end
    clear_counts();
    forced_clone = 60;
    shape(30, 100, 4'b0100, 1'b0);
    run(100, 1'b1);
    shape(0, 100, 4'hF, 1'b0);
    settle();
    force_length = 1'b0;
    if (sent[2] != 2 || dropped_token[2] == 0) begin
      $display("ERROR: 2 tokens left sent %0d reports of 1 beat and dropped %0d", sent[2],
               dropped_token[2]);
      errors++;
    end
    reg_write(collector_base(2) + 16'h2C, 32'hFFFF_FFFF);
    reg_write(collector_base(2) + 16'h30, 32'd255);
    settle();
    run(300, 1'b0);

    // FIFO full while the stream is stopped, with a request in every cycle.
    // The FIFO holds RPT_FIFO_BEATS beats and the output slice two more.
    clear_counts();
    shape(100, 0, 4'hF, 1'b0);
    run(60, 1'b1);
    shape(0, 0, 4'hF, 1'b0);
    run(40, 1'b0);
    fill = sent_beats[0] + sent_beats[1] + sent_beats[2] + sent_beats[3];
    if (fill + RPT_MAX_BEATS - 1 < RPT_FIFO_BEATS + 2 || fill > RPT_FIFO_BEATS + 2 ||
        dropped_full == 0 || sent[0] + sent[1] + sent[2] + sent[3] + dropped_full != 60) begin
      $display("ERROR: stopped stream held %0d beats and dropped %0d reports", fill, dropped_full);
      errors++;
    end
    shape(0, 100, 4'hF, 1'b0);
    settle();
    $display("tb_rpt: stopped stream held %0d beats", fill);

    // The same with requests 16 cycles apart, where the first drop must come
    // after exactly (RPT_FIFO_BEATS + 2) / b reports of b beats
    spaced_fill(0, 60);
    spaced_fill(0, 71);
    spaced_fill(12, 128);
    spaced_fill(12, 256);
    spaced_fill(0, 542);
    spaced_fill(12, RPT_CLONE_MAX);
  endtask

  // Fills the stopped stream with reports of one length, placed 16 cycles
  // apart from an empty report path
  task automatic spaced_fill(input int unsigned words, input int unsigned clone);
    int unsigned length;
    int unsigned beats;
    int          expected;
    length = 58 + 4 * words + clone;
    beats = beats_of(words, clone);
    expected = (RPT_FIFO_BEATS + 2) / beats;
    force_length = 1'b1;
    forced_words = words;
    forced_clone = clone;
    settle();
    clear_counts();
    for (int i = 0; i < expected + 3; i++) begin
      shape(100, 0, 4'hF, 1'b0);
      run(1, 1'b1);
      shape(0, 0, 4'hF, 1'b0);
      run(15, 1'b0);
    end
    force_length = 1'b0;
    if (first_full_sent != expected || sent[0] + sent[1] + sent[2] + sent[3] != 32'(expected)) begin
      $display(
          "ERROR: reports of %0d bytes 16 cycles apart: first drop after %0d, %0d placed, expected %0d",
          length, first_full_sent, sent[0] + sent[1] + sent[2] + sent[3], expected);
      errors++;
    end
    $display("tb_rpt: reports of %0d beats 16 cycles apart, first drop after %0d placed", beats,
             first_full_sent);
    shape(0, 100, 4'hF, 1'b0);
    settle();
  endtask

  // A collector's beats against its bucket size plus the rate over span_ns,
  // within 1%
  task automatic check_rate(input int unsigned c, input logic [31:0] rate, input int unsigned burst,
                            input longint unsigned span_ns);
    real expected;
    real ratio;
    expected = real'(rate) * real'(span_ns) / 4294967296.0 + real'(burst);
    ratio = real'(sent_beats[c]) / expected;
    $display(
        "tb_rpt: collector %0d sent %0d beats in %0d of %0d reports, expected %0.1f (ratio %0.5f)",
        c, sent_beats[c], sent[c], sent[c] + dropped_token[c], expected, ratio);
    if (ratio < 0.99 || ratio > 1.01) begin
      $display("ERROR: collector %0d rate off by more than 1%%", c);
      errors++;
    end
  endtask

  // 100,000 requests offered after 2,000 idle cycles to the collectors of
  // mask, of at most beats_max beats, with m_axis ready in ready percent of
  // the cycles, then the FIFO drained. Gives the time the requests took; no
  // report may be dropped for a full FIFO.
  task automatic rate_run(input int unsigned ready, input logic [3:0] mask,
                          input int unsigned beats_max, input bit rotate,
                          output longint unsigned span_ns);
    longint unsigned start_ns;
    settle();
    run(2000, 1'b0);
    clear_counts();
    shape(100, ready, mask, 1'b0);
    max_beats = beats_max;
    round_robin = rotate;
    start_ns = time_ns;
    run(100_000, 1'b1);
    span_ns = time_ns - start_ns;
    shape(0, 100, 4'hF, 1'b0);
    settle();
    if (dropped_full != 0) begin
      $display("ERROR: %0d reports dropped for a full FIFO in the rate run", dropped_full);
      errors++;
    end
  endtask

  // Reports of one to six beats offered above each collector's rate for
  // 100,000 requests, with a bucket of six tokens. The rate is in beats.
  task automatic rate_phase();
    localparam int BURST = 6;
    logic [31:0] set[NUM_COLLECTORS];
    longint unsigned span_ns;
    set[0] = 32'd17179869;  // 0.004 tokens per ns
    set[1] = 32'd42949673;  // 0.01
    set[2] = 32'd85899346;  // 0.02
    set[3] = 32'd128849019;  // 0.03
    for (int c = 0; c < NUM_COLLECTORS; c++) begin
      program_collector(c, set[c], 8'(BURST));
    end
    rate_run(85, 4'hF, BURST, 1'b1, span_ns);
    for (int c = 0; c < NUM_COLLECTORS; c++) begin
      check_rate(c, set[c], BURST, span_ns);
    end
  endtask

  // One collector offered a request in every cycle for 100,000 requests,
  // from a full bucket. The beats sent are the size plus the rate over the
  // time of the requests.
  task automatic one_collector_rate(input int unsigned c, input logic [31:0] rate,
                                    input int unsigned burst, input int unsigned beats_max);
    longint unsigned span_ns;
    program_collector(c, rate, 8'(burst));
    rate_run(100, 4'(1 << c), beats_max, 1'b0, span_ns);
    check_rate(c, rate, burst, span_ns);
  endtask

  // First one-beat reports and a bucket of one token, so that every token is
  // taken from a full bucket, then reports of one to eleven beats and a
  // bucket of eleven, at 0.01 tokens per ns
  task automatic single_rate_phase();
    one_collector_rate(1, 32'd42949673, 1, 1);
    one_collector_rate(1, 32'd42949673, RPT_MAX_BEATS, RPT_MAX_BEATS);
  endtask

  // Reports of one length with a bucket of that many tokens at 0.07 tokens
  // per ns: one-beat reports with a bucket of one, then two-beat reports with
  // a bucket of two. The bucket fills in the cycle of nearly every report.
  // Last, reports of one to three beats into a bucket of one token that
  // gains 2.8 tokens a cycle, where only the one-beat reports can be paid.
  task automatic burst_rate_phase();
    localparam logic [31:0] RATE = 32'd300_000_000;
    force_length = 1'b1;
    forced_words = 0;
    forced_clone = 60;
    one_collector_rate(2, RATE, 1, 1);
    forced_words = 12;
    forced_clone = 128;
    one_collector_rate(2, RATE, 2, 2);
    force_length = 1'b0;

    program_collector(2, 32'hFFFF_FFFF, 8'd1);
    settle();
    run(200, 1'b0);
    clear_counts();
    shape(100, 100, 4'b0100, 1'b0);
    max_beats = 3;
    run(5000, 1'b1);
    shape(0, 100, 4'hF, 1'b0);
    settle();
    $display("tb_rpt: bucket of one token sent %0d beats in %0d reports, %0d dropped",
             sent_beats[2], sent[2], dropped_token[2]);
    if (sent_beats[2] != sent[2] || sent[2] == 0 || dropped_token[2] == 0) begin
      $display("ERROR: a bucket of one token sent %0d beats in %0d reports", sent_beats[2],
               sent[2]);
      errors++;
    end
  endtask

  // Reset in the middle of a report, with traffic on both sides
  task automatic reset_phase();
    int unsigned guard;
    for (int c = 0; c < NUM_COLLECTORS; c++) begin
      program_collector(c, 32'hFFFF_FFFF, 8'd255);
    end
    settle();
    run(300, 1'b0);
    shape(60, 30, 4'hF, 1'b0);
    guard = 0;
    do begin
      cycle_step(1'b1);
      guard++;
    end while (!(r_tvalid && !r_tlast && !r_tready && expected_reports.size() > 2) &&
               guard < 10000);

    // Reset: outputs fall at the first edge, everything in flight is lost
    @(negedge clk);
    cycle++;
    rst_n = 1'b0;
    req_valid = 1'b0;
    beat_valid = 1'b0;
    rb_req = '0;
    repeat (2) begin
      @(negedge clk);
      cycle++;
      if (r_tvalid !== 1'b0 || events !== '0 || rb_rsp !== '0) begin
        $display("ERROR cycle %0d: outputs active during reset", cycle);
        errors++;
      end
    end
    rst_n = 1'b1;
    pending.delete();
    stream_beats.delete();
    long_pending = 0;
    expected_reports.delete();
    expected_collector.delete();
    rb_todo.delete();
    rb_expect.delete();
    rb_pending = 1'b0;
    model_write_due = 1'b0;
    in_report = 1'b0;
    stalled = 1'b0;
    check_counters(1'b0);
    model_reset();

    // A request and register accesses in the first cycles after reset
    shape(100, 100, 4'b0001, 1'b0);
    reg_expect(collector_base(0) + 16'h2C);
    reg_expect(collector_base(3) + 16'h34);
    clear_counts();
    run(1, 1'b1);
    shape(0, 100, 4'hF, 1'b0);
    settle();
    if (dropped_token[0] != 1) begin
      $display("ERROR: request right after reset not dropped for a token");
      errors++;
    end
    check_registers();
    settle();
    exact_phase(3000);
  endtask

  // ===========================================================================
  // Model
  // ===========================================================================
  function automatic void model_reset();
    mi_dpi_rpt_reset();
    for (int k = 0; k < 4; k++) begin
      outcome_total[k] = 0;
    end
    for (int c = 0; c < NUM_COLLECTORS; c++) begin
      seq_model[c] = 0;
      for (int w = 0; w < TEMPLATE_WORDS; w++) begin
        templates[c][w] = 0;
      end
    end
  endfunction

  // ===========================================================================
  // Main
  // ===========================================================================
  initial begin
    rng = new(run_seed());
    errors = 0;
    cycle = 0;
    cycle_limit = max_cycles(2_000_000);
    if (!$value$plusargs("mode=%s", mode)) begin
      mode = "exact";
    end
    time_ps = 64'(rng.below(1 << 30)) * 1000;
    time_ns = TIME_W'(time_ps / 1000);
    rst_n = 1'b0;
    req_valid = 1'b0;
    req = '0;
    r_tready = 1'b0;
    rpt_enable = 1'b1;
    node_id = 32'(rng.next());
    rb_req = '0;
    rb_pending = 1'b0;
    model_write_due = 1'b0;
    in_report = 1'b0;
    stalled = 1'b0;
    reports_checked = 0;
    beat_valid = 1'b0;
    beat_data = '0;
    long_pending = 0;
    foreach (beats_seen[b]) beats_seen[b] = 0;
    total_requests = 0;
    model_mismatches = 0;
    next_collector = 0;
    force_length = 1'b0;
    mi_model_check_sizes();
    model_reset();
    clear_counts();
    shape(0, 100, 4'hF, 1'b0);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    check_registers();
    settle();
    case (mode)
      "exact": begin
        exact_phase(20000);
        exact_phase(5000);
      end
      "backpressure": backpressure_phase(40000);
      "drops": drop_phase();
      "rate": rate_phase();
      "rate_single": single_rate_phase();
      "rate_burst": burst_rate_phase();
      "reset": begin
        reset_phase();
        reset_phase();
      end
      default: begin
        $display("ERROR: unknown mode %s", mode);
        errors++;
      end
    endcase
    settle();
    check_counters(1'b1);

    if (reports_checked == 0) begin
      $display("ERROR: no report was checked");
      errors++;
    end
    $display(
        "tb_rpt: mode %s, %0d requests, %0d reports checked, %0d cycles, %0d outcomes unlike the model",
        mode, total_requests, reports_checked, cycle, model_mismatches);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("ERROR: %0d errors", errors);
    end
    $finish;
  end

endmodule
