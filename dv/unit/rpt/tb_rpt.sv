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
  localparam int REQUEST_LAG = 5;
  localparam int WRITE_LAG = 2;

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
    bit              enable;
    logic [31:0]     node_id;
    longint unsigned now_ns;
  } pending_t;

  mi_tb_random                  rng;
  string                        mode;
  int unsigned                  errors;
  longint unsigned              time_ps;

  // Templates and sequence numbers for the second reference
  template_t                    templates           [NUM_COLLECTORS];
  logic            [      31:0] seq_model           [NUM_COLLECTORS];

  // Traffic shape of the running phase
  int unsigned                  req_pct;
  int unsigned                  ready_pct;
  logic            [       3:0] collector_mask;
  bit                           round_robin;
  int unsigned                  next_collector;
  bit                           strict;
  bit                           force_length;
  int unsigned                  forced_words;
  int unsigned                  forced_clone;

  // Requests waiting for their outcome, reports waiting on the stream
  pending_t                     pending             [             $];
  bytes_t                       expected_reports    [             $];
  int unsigned                  expected_collector  [             $];
  bytes_t                       receiving;
  bit                           in_report;
  int unsigned                  receiving_collector;

  // Register accesses
  rb_req_t                      rb_todo             [             $];
  response_t                    rb_expect           [             $];
  bit                           rb_pending;
  response_t                    rb_current;

  // A register write reaches the model after the cycle in which it takes
  // effect, so that a request of that cycle still sees the old value
  bit                           model_write_due;
  rb_req_t                      model_write;
  longint unsigned              model_write_ns;

  // Stream protocol memory
  bit                           stalled;
  logic            [DATA_W-1:0] stalled_data;
  logic            [KEEP_W-1:0] stalled_keep;
  logic            [       3:0] stalled_flags;

  // Outcome counts of the phase and in all
  int unsigned                  sent                [NUM_COLLECTORS];
  int unsigned                  dropped_token       [NUM_COLLECTORS];
  int unsigned                  dropped_full;
  int unsigned                  dropped_off;
  int                           first_full_sent;
  int unsigned                  reports_checked;
  int unsigned                  total_requests;
  int unsigned                  model_mismatches;

  // Outcomes since the last reset, by model outcome code
  int unsigned                  outcome_total       [             4];

  // ===========================================================================
  // Requests
  // ===========================================================================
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
    r = rpt_req_t'(raw);
    r.collector = 2'(collector);
    case (rng.below(
        6
    ))
      0: r.clone_bytes = 8'd128;
      1: r.clone_bytes = 8'(60 + rng.below(10));
      2: r.clone_bytes = 8'(1 + rng.below(4));
      default: r.clone_bytes = 8'(1 + rng.below(128));
    endcase
    case (rng.below(
        5
    ))
      0: r.md_words = 4'd12;
      1: r.md_words = 4'd0;
      default: r.md_words = 4'(rng.below(13));
    endcase
    if (force_length) begin
      r.md_words = 4'(forced_words);
      r.clone_bytes = 8'(forced_clone);
    end
    // Clone bytes past the frame are zero, as the deparser sends them
    for (int b = int'(r.clone_bytes); b < RPT_CLONE_BYTES; b++) begin
      r.clone[8*b+:8] = 8'h00;
    end
    return r;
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
    for (int w = 0; w < 32; w++) begin
      clone[w] = p.req.clone[32*w+:32];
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
      second = report(p.req, seq_model[c], p.node_id, templates[c]);
      if (frame != second) begin
        $display("ERROR cycle %0d: model and second reference disagree on a report", cycle);
        errors++;
      end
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
    end
    if (!r_sof && !r_tlast) begin
      $display("ERROR cycle %0d: report longer than two beats", cycle);
      errors++;
    end
    if (r_tlast) begin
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
      void'(mi_dpi_rpt_write(32'(model_write.addr), model_write.wdata, model_write_ns));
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
    end
    r_tready  = rng.chance(ready_pct);
    req_valid = 1'b0;
    if (allow_request && rng.chance(req_pct)) begin
      c = pick_collector();
      req_valid = 1'b1;
      req = random_request(c);
      pending.push_back('{req: req, enable: rpt_enable, node_id: node_id,
                        now_ns: time_back_ns(REQUEST_LAG)});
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
            rb_pending) && guard < 100000) begin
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
  endfunction

  // Below every limit each report matches the reference, none is dropped
  task automatic exact_phase(input int unsigned cycles);
    for (int c = 0; c < NUM_COLLECTORS; c++) begin
      program_collector(c, 32'hFFFF_FFFF, 8'd255);
    end
    shape(0, 100, 4'hF, 1'b0);
    settle();
    run(400, 1'b0);
    shape(15, 90, 4'hF, 1'b1);
    run(cycles, 1'b1);
    shape(0, 100, 4'hF, 1'b0);
    settle();
    node_id = 32'(rng.next());
    check_registers();
    settle();
  endtask

  // Output backpressure of every kind: reports still come out whole and in
  // order, and the requests are never held
  task automatic backpressure_phase(input int unsigned cycles);
    for (int c = 0; c < NUM_COLLECTORS; c++) begin
      program_collector(c, 32'h4000_0000 >> rng.below(4), 8'(4 + rng.below(60)));
    end
    settle();
    run(200, 1'b0);
    for (int part = 0; part < 8; part++) begin
      shape(10 + rng.below(60), 5 + rng.below(95), 4'(1 + rng.below(15)), 1'b0);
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

    // A bucket of 5 tokens with no refill
    reg_write(collector_base(2) + 16'h30, 32'd5);
    settle();
    run(50, 1'b0);
    reg_write(collector_base(2) + 16'h2C, 32'd0);
    settle();
    clear_counts();
    shape(30, 100, 4'b0100, 1'b0);
    run(100, 1'b1);
    shape(0, 100, 4'hF, 1'b0);
    settle();
    if (sent[2] != 5 || dropped_token[2] == 0) begin
      $display("ERROR: bucket of 5 tokens sent %0d and dropped %0d", sent[2], dropped_token[2]);
      errors++;
    end
    reg_write(collector_base(2) + 16'h2C, 32'hFFFF_FFFF);
    reg_write(collector_base(2) + 16'h30, 32'd255);
    settle();
    run(300, 1'b0);

    // Queue full while the stream is stopped, with a request in every
    // cycle. The FIFO holds RPT_FIFO_DEPTH and the path behind it up to
    // five more.
    clear_counts();
    shape(100, 0, 4'hF, 1'b0);
    run(60, 1'b1);
    shape(0, 0, 4'hF, 1'b0);
    run(2, 1'b0);
    fill = sent[0] + sent[1] + sent[2] + sent[3];
    if (fill < RPT_FIFO_DEPTH || fill > RPT_FIFO_DEPTH + 5 || dropped_full == 0 ||
        fill + dropped_full != 60) begin
      $display("ERROR: stopped stream held %0d reports and dropped %0d", fill, dropped_full);
      errors++;
    end
    shape(0, 100, 4'hF, 1'b0);
    settle();
    $display("tb_rpt: stopped stream held %0d reports", fill);

    // The same with requests 20 cycles apart, where the first drop must come
    // after exactly RPT_FIFO_DEPTH + 5 reports of one beat, or + 4 of two
    spaced_fill(0, 60);
    spaced_fill(12, 128);
    spaced_fill(0, 71);
  endtask

  // Fills the stopped stream with reports of one length, placed 20 cycles
  // apart from an empty report path
  task automatic spaced_fill(input int unsigned words, input int unsigned clone);
    int unsigned length;
    int          expected;
    length = 58 + 4 * words + clone;
    expected = RPT_FIFO_DEPTH + (length > 128 ? 4 : 5);
    force_length = 1'b1;
    forced_words = words;
    forced_clone = clone;
    settle();
    clear_counts();
    for (int i = 0; i < RPT_FIFO_DEPTH + 8; i++) begin
      shape(100, 0, 4'hF, 1'b0);
      run(1, 1'b1);
      shape(0, 0, 4'hF, 1'b0);
      run(19, 1'b0);
    end
    force_length = 1'b0;
    if (first_full_sent != expected || sent[0] + sent[1] + sent[2] + sent[3] != 32'(expected)) begin
      $display(
          "ERROR: reports of %0d bytes 20 cycles apart: first drop after %0d, %0d placed, expected %0d",
          length, first_full_sent, sent[0] + sent[1] + sent[2] + sent[3], expected);
      errors++;
    end
    $display("tb_rpt: reports of %0d bytes 20 cycles apart, first drop after %0d placed", length,
             first_full_sent);
    shape(0, 100, 4'hF, 1'b0);
    settle();
  endtask

  // Reports offered above each collector's rate for 100,000 requests
  task automatic rate_phase();
    logic [31:0] set[NUM_COLLECTORS];
    longint unsigned start_ns;
    longint unsigned span_ns;
    real expected;
    real ratio;
    set[0] = 32'd17179869;  // 0.004 tokens per ns
    set[1] = 32'd42949673;  // 0.01
    set[2] = 32'd85899346;  // 0.02
    set[3] = 32'd128849019;  // 0.03
    for (int c = 0; c < NUM_COLLECTORS; c++) begin
      program_collector(c, set[c], 8'd4);
    end
    settle();
    run(2000, 1'b0);
    clear_counts();
    shape(100, 85, 4'hF, 1'b0);
    round_robin = 1'b1;
    start_ns = time_ns;
    run(100_000, 1'b1);
    span_ns = time_ns - start_ns;
    shape(0, 100, 4'hF, 1'b0);
    settle();
    for (int c = 0; c < NUM_COLLECTORS; c++) begin
      expected = real'(set[c]) * real'(span_ns) / 4294967296.0 + 4.0;
      ratio = real'(sent[c]) / expected;
      $display("tb_rpt: collector %0d sent %0d of %0d, expected %0.1f (ratio %0.5f)", c, sent[c],
               sent[c] + dropped_token[c], expected, ratio);
      if (ratio < 0.99 || ratio > 1.01) begin
        $display("ERROR: collector %0d rate off by more than 1%%", c);
        errors++;
      end
    end
    if (dropped_full != 0) begin
      $display("ERROR: %0d reports dropped for a full queue in the rate run", dropped_full);
      errors++;
    end
  endtask

  // One collector with a bucket of one token and a request in every cycle
  // for 100,000 requests, so that every token is taken from a full bucket
  task automatic single_rate_phase();
    localparam logic [31:0] RATE = 32'd42949673;  // 0.01 tokens per ns
    longint unsigned start_ns;
    longint unsigned span_ns;
    real expected;
    real ratio;
    program_collector(1, RATE, 8'd1);
    settle();
    run(2000, 1'b0);
    clear_counts();
    shape(100, 100, 4'b0010, 1'b0);
    start_ns = time_ns;
    run(100_000, 1'b1);
    span_ns = time_ns - start_ns;
    shape(0, 100, 4'hF, 1'b0);
    settle();
    expected = real'(RATE) * real'(span_ns) / 4294967296.0 + 1.0;
    ratio = real'(sent[1]) / expected;
    $display("tb_rpt: collector 1 sent %0d of %0d, expected %0.1f (ratio %0.5f)", sent[1],
             sent[1] + dropped_token[1], expected, ratio);
    if (ratio < 0.99 || ratio > 1.01) begin
      $display("ERROR: collector 1 rate off by more than 1%%");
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
