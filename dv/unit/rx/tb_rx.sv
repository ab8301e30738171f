// =============================================================================
// tb_rx.sv : unit testbench of the receive unit
// =============================================================================

module tb_rx;

  import mi_pkg::*;
  import mi_tb_pkg::*;
  import mi_rx_ref_pkg::*;

  localparam longint MAINT_WAIT = 16;
  localparam longint MAINT_SHORT_MAX = 20;
  localparam longint MAINT_LONG_MAX = 4;
  localparam longint EVENT_EARLY = 1;
  localparam longint EVENT_LATE = 4;
  localparam longint SLOT_LAT = longint'(RX_LAT);
  localparam longint RESULT_LAT = longint'(HP_LAT);
  localparam int DRAIN_CYCLES = 400;
  localparam int DL_SLACK = 6;
  localparam int HRF_SLACK = 2;
  localparam logic [RB_ADDR_W-1:0] ADDR_RUNT = RB_RX;
  localparam logic [RB_ADDR_W-1:0] ADDR_GIANT = RB_RX + RB_ADDR_W'('h4);

  // ===========================================================================
  // Test selection
  // ===========================================================================
  typedef enum int {
    MODE_DIRECTED,
    MODE_RANDOM,
    MODE_FULLRATE,
    MODE_PRESSURE,
    MODE_RESET,
    MODE_LINERATE
  } mode_e;

  mode_e                      mode;
  string                      mode_name;
  int unsigned                run_cycles;
  int unsigned                watchdog;
  mi_tb_random                rng;
  mi_rx_ref                   ref_model;
  int unsigned                errors;

  // Traffic shape
  int                         gap_in_pct;
  int                         gap_between_pct;
  int                         error_pct;
  int                         maint_pct;
  int                         long_pct;
  int                         dl_pop_pct;
  int                         hrf_pop_pct;
  int                         reset_per_mille;
  int                         short_frames;
  int                         sweep_length;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================
  logic                       clk;
  logic                       rst_n;
  logic                       s_tvalid;
  logic                       s_tready;
  logic          [DATA_W-1:0] s_tdata;
  logic          [KEEP_W-1:0] s_tkeep;
  logic                       s_tlast;
  logic                       s_sof;
  sideband_t                  s_sb;
  rb_req_t                    rb_req;
  rb_rsp_t                    rb_rsp;
  logic                       sweep_active;
  logic                       maint_valid;
  maint_t                     maint;
  logic                       maint_long;
  logic                       maint_ready;
  rx_slot_t                   slot;
  logic                       dl_push;
  dl_beat_t                   dl_beat;
  logic          [       8:0] dl_used;
  logic                       hrf_pop;
  frame_events_t              events;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  mi_rx u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_s_tvalid    (s_tvalid),
      .o_s_tready    (s_tready),
      .i_s_tdata     (s_tdata),
      .i_s_tkeep     (s_tkeep),
      .i_s_tlast     (s_tlast),
      .i_s_sof       (s_sof),
      .i_s_sb        (s_sb),
      .i_rb_req      (rb_req),
      .o_rb_rsp      (rb_rsp),
      .i_sweep_active(sweep_active),
      .i_maint_valid (maint_valid),
      .i_maint       (maint),
      .i_maint_long  (maint_long),
      .o_maint_ready (maint_ready),
      .o_slot        (slot),
      .o_dl_push     (dl_push),
      .o_dl_beat     (dl_beat),
      .i_dl_used     (dl_used),
      .i_hrf_pop     (hrf_pop),
      .o_events      (events)
  );

  // ===========================================================================
  // Frame generator
  // ===========================================================================
  typedef struct {
    bit                idle;
    logic [DATA_W-1:0] data;
    logic [KEEP_W-1:0] keep;
    bit                last;
    bit                sof;
    sideband_t         sb;
  } item_t;

  item_t tx_queue[$];
  bit    frame_open_tx;
  bit    generate_on;
  int    edge_lengths[6] = '{127, 128, 129, 255, 256, 257};

  function automatic logic [DATA_W-1:0] random_data();
    logic [DATA_W-1:0] value;
    for (int i = 0; i < DATA_W / 64; i++) begin
      value[64*i+:64] = rng.next();
    end
    return value;
  endfunction

  function automatic sideband_t random_sideband(input bit err);
    sideband_t value;
    value.ig_port   = PORT_W'(rng.next());
    value.eg_port   = PORT_W'(rng.next());
    value.qid       = QID_W'(rng.next());
    value.enq_depth = DEPTH_W'(rng.next());
    value.deq_depth = DEPTH_W'(rng.next());
    value.ig_ts     = TS_W'(rng.next());
    value.err       = err;
    return value;
  endfunction

  // Bad keep patterns, for the beat's own tlast
  function automatic logic [KEEP_W-1:0] broken_keep(input bit last);
    logic [KEEP_W-1:0] keep;
    int                choice;
    int                count;
    choice = int'(rng.below(4));
    count  = 1 + int'(rng.below(KEEP_W - 1));
    case (choice)
      0: keep = '0;
      1: keep = first_bytes(count);
      2: keep = first_bytes(count) << (1 + rng.below(8));
      default: keep = KEEP_W'(rng.bits(KEEP_W));
    endcase
    if (!keep_malformed(keep, last)) begin
      keep[0] = 1'b0;
      keep[KEEP_W-1] = 1'b1;
    end
    return keep;
  endfunction

  function automatic int random_length();
    int pick;
    if (short_frames != 0) begin
      return 1 + int'(rng.below(3 * BEAT_BYTES));
    end
    pick = int'(rng.below(100));
    if (pick < 25) return 1 + int'(rng.below(BEAT_BYTES));
    if (pick < 35) return 56 + int'(rng.below(12));
    if (pick < 55) return BEAT_BYTES + 1 + int'(rng.below(BEAT_BYTES));
    if (pick < 80) return 257 + int'(rng.below(1300));
    return 1500 + int'(rng.below(9300 - 1500 + 1));
  endfunction

  function automatic void push_idle(input int count);
    item_t item;
    item      = '{default: '0};
    item.idle = 1'b1;
    repeat (count) tx_queue.push_back(item);
  endfunction

  function automatic void push_beat(input logic [KEEP_W-1:0] keep, input bit last, input bit sof,
                                    input sideband_t sb);
    item_t item;
    item.idle = 1'b0;
    item.data = random_data();
    item.keep = keep;
    item.last = last;
    item.sof  = sof;
    item.sb   = sof ? sb : random_sideband(rng.chance(50));
    tx_queue.push_back(item);
  endfunction

  // One frame with optional faults. The frame is left open for an abort,
  // so the next frame's first beat cuts it.
  function automatic void push_frame(input int length, input bit sb_err, input bit bad_early,
                                     input bit bad_late, input bit empty_last, input int cut_at);
    int                     beats;
    int                     bad_beat;
    sideband_t              sb;
    logic      [KEEP_W-1:0] keep;
    bit                     last;

    beats    = (length + BEAT_BYTES - 1) / BEAT_BYTES;
    sb       = random_sideband(sb_err);
    bad_beat = -1;
    if (bad_early) begin
      bad_beat = int'(rng.below((beats < WIN_BEATS) ? beats : WIN_BEATS));
    end else if (bad_late && beats > WIN_BEATS) begin
      bad_beat = WIN_BEATS + int'(rng.below(beats - WIN_BEATS));
    end
    for (int i = 0; i < beats; i++) begin
      if (cut_at > 0 && i == cut_at) begin
        return;
      end
      last = (i == beats - 1) && !empty_last && cut_at == 0;
      keep = (i == beats - 1) ? first_bytes(length - i * BEAT_BYTES) : '1;
      if (i == bad_beat) begin
        keep = broken_keep(last);
      end
      push_beat(keep, last, i == 0, sb);
      if (i != beats - 1 && rng.chance(gap_in_pct)) begin
        push_idle(1 + int'(rng.below(3)));
      end
    end
    if (empty_last && cut_at == 0) begin
      push_beat('0, 1'b1, 1'b0, sb);
    end
  endfunction

  // Random traffic item: a frame, possibly faulty, or stray beats
  function automatic void push_random();
    int length;
    int fault;
    int beats;
    int cut;

    // Length sweep byte by byte, then random up to the giant limit
    if (mode == MODE_LINERATE) begin
      if (sweep_length <= 300) begin
        push_frame(sweep_length, 1'b0, 1'b0, 1'b0, 1'b0, 0);
        sweep_length++;
      end else begin
        push_frame(60 + int'(rng.below(GIANT_RESET - 59)), 1'b0, 1'b0, 1'b0, 1'b0, 0);
      end
      return;
    end

    // Full-rate runs of one-beat frames leave no gap for a maintenance slot
    if (mode == MODE_FULLRATE && rng.chance(3)) begin
      repeat (24) push_frame(60 + int'(rng.below(BEAT_BYTES - 59)), 1'b0, 1'b0, 1'b0, 1'b0, 0);
      return;
    end
    length = random_length();
    beats  = (length + BEAT_BYTES - 1) / BEAT_BYTES;
    fault  = rng.chance(error_pct) ? int'(rng.below(9)) : -1;
    cut    = 0;
    case (fault)
      0: push_frame(length, 1'b1, 1'b0, 1'b0, 1'b0, 0);
      1: push_frame(length, 1'b0, 1'b1, 1'b0, 1'b0, 0);
      2: begin
        length = (length + 3 * BEAT_BYTES > 9300) ? 9300 : length + 3 * BEAT_BYTES;
        push_frame(length, 1'b0, 1'b0, 1'b1, 1'b0, 0);
      end
      3: push_frame(length, 1'b0, 1'b0, 1'b0, 1'b1, 0);
      4: begin
        cut = (beats > 1) ? 1 + int'(rng.below(beats - 1)) : 1;
        push_frame((beats > 1) ? length : length + BEAT_BYTES, 1'b0, 1'b0, 1'b0, 1'b0, cut);
      end
      5: begin
        // One open beat cut by a one-beat frame
        push_frame(2 * BEAT_BYTES, rng.chance(20), rng.chance(20), 1'b0, 1'b0, 1);
        push_frame(1 + int'(rng.below(BEAT_BYTES)), 1'b0, rng.chance(20), 1'b0, 1'b0, 0);
      end
      6: push_beat('0, 1'b1, 1'b1, random_sideband(rng.chance(50)));
      7: begin
        repeat (1 + rng.below(3)) push_beat(KEEP_W'(rng.bits(KEEP_W)), rng.chance(50), 1'b0, '0);
      end
      8: begin
        // Empty first beat, then cut or ended by an empty last beat
        push_beat('0, 1'b0, 1'b1, random_sideband(1'b0));
        if (rng.chance(50)) begin
          push_beat('0, 1'b1, 1'b0, '0);
        end
      end
      default: push_frame(length, 1'b0, 1'b0, 1'b0, 1'b0, 0);
    endcase
    if (rng.chance(gap_between_pct)) begin
      push_idle(1 + int'(rng.below(6)));
    end
  endfunction

  // Every case of the input table and the slot special cases, one by one
  function automatic void push_directed();
    sideband_t sb;
    int        spacing;
    spacing = 12;

    push_beat('1, 1'b0, 1'b0, '0);
    push_beat('1, 1'b1, 1'b0, '0);
    push_idle(spacing);
    for (int length = 1; length <= 3 * BEAT_BYTES + 1; length += 37) begin
      push_frame(length, 1'b0, 1'b0, 1'b0, 1'b0, 0);
    end
    push_idle(spacing);
    for (int length = 56; length <= 64; length++) begin
      push_frame(length, 1'b0, 1'b0, 1'b0, 1'b0, 0);
    end
    foreach (edge_lengths[i]) begin
      push_frame(edge_lengths[i], 1'b0, 1'b0, 1'b0, 1'b0, 0);
      push_idle(2);
    end
    push_frame(9216, 1'b0, 1'b0, 1'b0, 1'b0, 0);
    push_frame(9217, 1'b0, 1'b0, 1'b0, 1'b0, 0);
    push_frame(200, 1'b1, 1'b0, 1'b0, 1'b0, 0);
    push_idle(spacing);

    // Malformed keep early and late
    push_frame(100, 1'b0, 1'b1, 1'b0, 1'b0, 0);
    push_frame(200, 1'b0, 1'b1, 1'b0, 1'b0, 0);
    push_frame(900, 1'b0, 1'b1, 1'b0, 1'b0, 0);
    push_frame(900, 1'b0, 1'b0, 1'b1, 1'b0, 0);
    push_idle(spacing);

    // Empty last beat at beats 2, 3 and 5
    push_frame(100, 1'b0, 1'b0, 1'b0, 1'b1, 0);
    push_frame(256, 1'b0, 1'b0, 1'b0, 1'b1, 0);
    push_frame(600, 1'b0, 1'b0, 1'b0, 1'b1, 0);
    push_idle(spacing);

    // One-beat empty frame, alone and back to back
    sb = random_sideband(1'b0);
    push_beat('0, 1'b1, 1'b1, sb);
    push_beat('0, 1'b1, 1'b1, sb);
    push_frame(70, 1'b0, 1'b0, 1'b0, 1'b0, 0);
    push_idle(spacing);

    // Aborts after one, two and four beats
    push_frame(600, 1'b0, 1'b0, 1'b0, 1'b0, 1);
    push_frame(600, 1'b0, 1'b0, 1'b0, 1'b0, 2);
    push_frame(600, 1'b0, 1'b0, 1'b0, 1'b0, 4);
    push_frame(300, 1'b0, 1'b0, 1'b0, 1'b0, 0);
    push_idle(spacing);

    // One open beat cut by one-beat frames, then back-to-back one-beat frames
    push_frame(600, 1'b0, 1'b0, 1'b0, 1'b0, 1);
    push_frame(80, 1'b0, 1'b0, 1'b0, 1'b0, 0);
    push_frame(90, 1'b0, 1'b0, 1'b0, 1'b0, 0);
    push_frame(600, 1'b0, 1'b0, 1'b0, 1'b0, 1);
    push_frame(80, 1'b0, 1'b0, 1'b0, 1'b0, 0);
    push_frame(600, 1'b0, 1'b0, 1'b0, 1'b0, 1);
    push_frame(600, 1'b0, 1'b0, 1'b0, 1'b0, 1);
    push_frame(40, 1'b0, 1'b0, 1'b0, 1'b0, 0);
    push_idle(spacing);

    // Empty first beat ended by an abort and by an empty last beat
    push_beat('0, 1'b0, 1'b1, sb);
    push_frame(300, 1'b0, 1'b0, 1'b0, 1'b0, 0);
    push_beat('0, 1'b0, 1'b1, sb);
    push_beat('0, 1'b1, 1'b0, sb);
    push_idle(spacing);

    // A beat with no kept byte inside a frame, then the frame is cut
    push_beat('1, 1'b0, 1'b1, sb);
    push_beat('0, 1'b0, 1'b0, sb);
    push_frame(64, 1'b0, 1'b0, 1'b0, 1'b0, 0);
    push_idle(spacing);
  endfunction

  // Frames past the largest received length, with GIANT_LIMIT at its largest
  // value, ended by tlast, by an empty last beat and by an abort. The last
  // one ends on a beat with no kept byte after 129 full beats.
  function automatic void push_oversize();
    sideband_t sb;
    int        lengths[5] = '{16383, 16384, 16385, 16511, 20000};
    foreach (lengths[i]) begin
      push_frame(lengths[i], 1'b0, 1'b0, 1'b0, 1'b0, 0);
      push_idle(2);
    end
    push_frame(16383, 1'b0, 1'b0, 1'b0, 1'b1, 0);
    push_frame(16384, 1'b0, 1'b0, 1'b0, 1'b1, 0);
    push_frame(20000, 1'b0, 1'b0, 1'b0, 1'b0, 129);
    push_frame(20000, 1'b0, 1'b0, 1'b0, 1'b0, 140);
    push_idle(4);
    sb = random_sideband(1'b0);
    push_beat('1, 1'b0, 1'b1, sb);
    repeat (128) push_beat('1, 1'b0, 1'b0, sb);
    push_beat('0, 1'b0, 1'b0, sb);
    push_beat('0, 1'b1, 1'b0, sb);
    push_frame(64, 1'b0, 1'b0, 1'b0, 1'b0, 0);
  endfunction

  // ===========================================================================
  // Stimulus state
  // ===========================================================================
  longint  cycle;
  bit      beat_shown;
  item_t   shown;
  bit      in_reset;
  longint  reset_end;
  int      sweep_left;
  bit      hold_traffic;

  // Delay line and header-result FIFO models
  int      dl_count;
  bit      dl_last_q         [         $];
  longint  dl_push_cycle     [         $];
  int      dl_frames_popped;
  longint  hrf_ready_at      [         $];
  int      hrf_popped;
  int      hrf_pop_now;
  int      dl_pop_now;

  // Maintenance source and the requests mi_rx holds, in order
  bit      maint_pending;
  longint  held_cycle        [         $];
  maint_t  held_maint        [         $];
  bit      held_long         [         $];
  longint  long_slot_at;
  int      maint_short_count;
  int      maint_long_count;
  int      maint_lat_max;

  // Register bus
  int      model_runt;
  int      model_giant;
  bit      rb_expect;
  bit      rb_expect_ack;
  bit      rb_expect_read;
  int      rb_expect_data;
  int      limit_writes;
  rb_req_t rb_writes         [         $];

  // Event counts of the design since the last reset
  int      dut_events        [NUM_EVENTS];

  // Throughput
  longint  offered_cycles;
  longint  accepted_beats;
  int      reset_count;
  int      resets_mid_frame;

  function automatic maint_t random_maint();
    maint_t value;
    value          = '0;
    value.op       = maint_op_e'(rng.below(3));
    value.table_id = table_e'(rng.below(8));
    value.stage    = 3'(rng.next());
    value.index    = MAINT_IDX_W'(rng.next());
    value.data     = MAINT_DATA_W'(rng.bits(MAINT_DATA_W));
    return value;
  endfunction

  task automatic fail(input string text);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, text);
  endtask

  function automatic void drop_held();
    void'(held_cycle.pop_front());
    void'(held_maint.pop_front());
    void'(held_long.pop_front());
  endfunction

  // ===========================================================================
  // Drive, half a cycle before each rising edge
  // ===========================================================================
  always @(negedge clk) begin
    // Reset episodes under traffic
    if (!in_reset && reset_per_mille != 0 && rst_n && rng.below(
            1000
        ) < reset_per_mille && sweep_left == 0) begin
      in_reset  = 1'b1;
      reset_end = cycle + 1 + longint'(rng.below(4));
      rst_n     = 1'b0;
      reset_count++;
      if (frame_open_tx) begin
        resets_mid_frame++;
      end
    end else if (in_reset && cycle >= reset_end) begin
      in_reset   = 1'b0;
      rst_n      = 1'b1;
      sweep_left = 4 + int'(rng.below(30));
    end

    // Reset sweep after every reset
    sweep_active = rst_n && sweep_left > 0;
    if (sweep_active) sweep_left--;

    // Traffic manager
    if (!beat_shown) begin
      while (tx_queue.size() == 0 && generate_on) begin
        if (mode == MODE_DIRECTED) begin
          generate_on = 1'b0;
        end else begin
          push_random();
        end
      end
      if (tx_queue.size() != 0 && !hold_traffic) begin
        shown = tx_queue.pop_front();
        if (!shown.idle) begin
          beat_shown    = 1'b1;
          frame_open_tx = shown.sof ? !shown.last : (frame_open_tx && !shown.last);
        end
      end
    end
    s_tvalid = beat_shown;
    s_tdata  = beat_shown ? shown.data : random_data();
    s_tkeep  = beat_shown ? shown.keep : KEEP_W'(rng.bits(KEEP_W));
    s_tlast  = beat_shown ? shown.last : rng.chance(50);
    s_sof    = beat_shown ? shown.sof : rng.chance(50);
    s_sb     = beat_shown ? shown.sb : random_sideband(rng.chance(50));

    // Table access source, held until taken, silent during reset and sweep
    if (!rst_n) begin
      maint_pending = 1'b0;
    end else if (!maint_pending && !sweep_active && rng.chance(maint_pct)) begin
      maint_pending = 1'b1;
      maint         = random_maint();
      maint_long    = rng.chance(long_pct);
    end
    maint_valid = maint_pending;
    if (!maint_pending) begin
      maint      = random_maint();
      maint_long = rng.chance(50);
    end

    // Header-result pops, one per frame slot once it has crossed the header path
    hrf_pop_now = 0;
    if (rst_n && hrf_ready_at.size() != 0 && hrf_ready_at[0] <= cycle && rng.chance(
            hrf_pop_pct
        )) begin
      hrf_pop_now = 1;
    end
    hrf_pop = hrf_pop_now != 0;

    // Delay line pops, only for frames whose header result was taken
    dl_pop_now = 0;
    if (rst_n && dl_last_q.size() != 0 && dl_push_cycle[0] + 1 <= cycle &&
        dl_frames_popped < hrf_popped && rng.chance(
            dl_pop_pct
        )) begin
      dl_pop_now = 1;
    end

    drive_register_bus();
  end

  // Register accesses: reads at random, limit writes only while input is idle
  task automatic drive_register_bus();
    int pick;
    rb_req = '0;
    if (!rst_n || in_reset) begin
      return;
    end
    if (rb_writes.size() != 0) begin
      rb_req = rb_writes.pop_front();
      return;
    end
    if (cycle == reset_end) begin
      rb_req.valid = 1'b1;
      rb_req.addr  = rng.chance(50) ? ADDR_RUNT : ADDR_GIANT;
      return;
    end
    if (!rng.chance(3)) begin
      return;
    end
    pick = int'(rng.below(4));
    rb_req.valid = 1'b1;
    rb_req.wdata = 32'(rng.next());
    case (pick)
      0: rb_req.addr = ADDR_RUNT;
      1: rb_req.addr = ADDR_GIANT;
      2: rb_req.addr = RB_RX + RB_ADDR_W'(4 * (2 + rng.below(62)));
      default: rb_req.addr = RB_ADDR_W'(rng.next());
    endcase
    if (rb_req.addr == ADDR_RUNT || rb_req.addr == ADDR_GIANT) begin
      rb_req.write = 1'b0;
    end else begin
      rb_req.write = rng.chance(50);
    end
  endtask

  // ===========================================================================
  // Check, at each rising edge
  // ===========================================================================
  rx_slot_t expected_slot;
  int       lo_index       [NUM_EVENTS];
  int       hi_index       [NUM_EVENTS];
  bit       sweep_past;
  bit       special_past;
  bit       starve_past;
  bit       long_past;
  bit       rst_past;
  int       dl_past;
  int       hrf_claim_past;
  int       hrf_claim;

  function automatic string slot_text(input rx_slot_t value);
    return $sformatf(
        "kind %0d len %0d final %0d bytes %0d rx %b tag %0d sb %h",
        value.kind,
        value.rx_len,
        value.len_final,
        value.win_bytes,
        value.rx,
        value.tag,
        value.sb
    );
  endfunction

  always @(posedge clk) begin
    bit     accepted;
    bit     take;
    bit     tready_free;
    longint latency;

    accepted = s_tvalid && s_tready && rst_n;
    take     = maint_valid && maint_ready;

    if (!rst_n) begin
      // Nothing is accepted while reset is low
      if (s_tready && !rst_past) fail("o_s_tready high after the first reset edge");
      if (maint_ready && !rst_past) fail("o_maint_ready high after the first reset edge");
      if (rb_rsp.ack && !rst_past) fail("register response during reset");
      ref_model.reset();
      dl_count = 0;
      dl_last_q.delete();
      dl_push_cycle.delete();
      dl_frames_popped = 0;
      hrf_ready_at.delete();
      hrf_popped  = 0;
      model_runt  = RUNT_RESET;
      model_giant = GIANT_RESET;
      rb_expect   = 1'b0;
      held_cycle.delete();
      held_maint.delete();
      held_long.delete();
      long_slot_at = -10;
      for (int i = 0; i < NUM_EVENTS; i++) begin
        dut_events[i] = 0;
        lo_index[i]   = 0;
        hi_index[i]   = 0;
      end
    end else begin
      // ---------------------------------------------------------------------
      // Input flow control
      // ---------------------------------------------------------------------
      if (sweep_past && s_tready) fail("o_s_tready high during the reset sweep");
      if (!rst_past && s_tready) fail("o_s_tready high in the first cycle after reset");

      hrf_claim = ref_model.frames_started - hrf_popped;
      if (accepted && s_sof && hrf_claim >= HRF_DEPTH) begin
        fail($sformatf("first beat accepted with %0d frames waiting for results", hrf_claim));
      end

      // Ready must be high when nothing explains a low
      tready_free = rst_past && !sweep_past && !special_past && !starve_past && !long_past &&
          (dl_past + DL_SLACK < DL_BEATS) &&
          (hrf_claim_past + HRF_SLACK < HRF_DEPTH);
      if (tready_free && !s_tready) fail("o_s_tready low with no reason");

      if (s_tvalid && rst_past && !sweep_past) offered_cycles++;
      if (accepted) begin
        accepted_beats++;
        ref_model.accept(cycle, s_tdata, s_tkeep, s_tlast, s_sof, s_sb);
      end

      // ---------------------------------------------------------------------
      // Header slots
      // ---------------------------------------------------------------------
      if (ref_model.slot_at.exists(cycle)) begin
        expected_slot = ref_model.slot_at[cycle];
        ref_model.slot_at.delete(cycle);
        if (slot.kind != SLOT_FRAME) begin
          fail($sformatf(
               "frame slot missing, expected %s, got kind %0d", slot_text(expected_slot), slot.kind
               ));
        end else if (slot.window != expected_slot.window ||
                     slot.win_bytes != expected_slot.win_bytes || slot.sb != expected_slot.sb ||
                     slot.rx_len != expected_slot.rx_len ||
                     slot.len_final != expected_slot.len_final || slot.rx != expected_slot.rx ||
                     slot.tag != expected_slot.tag) begin
          fail($sformatf(
               "frame slot differs\n  expected %s\n  got      %s%s",
               slot_text(
                   expected_slot
               ),
               slot_text(
                   slot
               ),
               (slot.window != expected_slot.window) ? "\n  window differs" : ""
               ));
        end
      end else if (slot.kind == SLOT_FRAME) begin
        fail($sformatf("unexpected frame slot %s", slot_text(slot)));
      end
      foreach (ref_model.slot_at[at]) begin
        if (at < cycle) fail($sformatf("expected slot of cycle %0d never checked", at));
        break;
      end

      // Maintenance slots: in request order, RX_LAT or more cycles after the
      // handshake, within the bound, and never on a frame slot
      if (slot.kind == SLOT_MAINT) begin
        if (held_cycle.size() == 0) begin
          fail("maintenance slot without a request");
        end else begin
          latency = cycle - held_cycle[0];
          if (slot.maint != held_maint[0]) fail("maintenance slot content differs");
          if (latency < SLOT_LAT)
            fail($sformatf("maintenance slot %0d cycles after it was taken", latency));
          if (latency > longint'(maint_lat_max)) maint_lat_max = int'(latency);
          if (held_long[0]) long_slot_at = cycle;
          drop_held();
        end
      end
      if (held_cycle.size() != 0) begin
        latency = cycle - held_cycle[0];
        if (latency >= (held_long[0] ? MAINT_LONG_MAX : MAINT_SHORT_MAX)) begin
          fail($sformatf("maintenance slot not placed %0d cycles after it was taken", latency));
          drop_held();
        end
      end
      if ((cycle - long_slot_at == 1 || cycle - long_slot_at == 2) && slot.kind != SLOT_EMPTY) begin
        fail($sformatf("slot of kind %0d inside a long maintenance slot", slot.kind));
      end

      // Ready is offered while no request is held, from the cycle after the
      // sweep and reset, whatever the request port shows
      if (maint_ready != (rst_past && !sweep_past && held_cycle.size() == 0)) begin
        fail($sformatf("o_maint_ready %0d with %0d requests held", maint_ready, held_cycle.size()));
      end

      if (take) begin
        held_cycle.push_back(cycle);
        held_maint.push_back(maint);
        held_long.push_back(maint_long);
        if (maint_long) begin
          maint_long_count++;
        end else begin
          maint_short_count++;
        end
        maint_pending = 1'b0;
      end

      // ---------------------------------------------------------------------
      // Delay line
      // ---------------------------------------------------------------------
      if (dl_push) begin
        if (dl_count >= DL_BEATS) fail("delay line written while full");
        if (ref_model.dl_words.size() == 0) begin
          fail("delay line word the reference does not have");
        end else begin
          dl_beat_t word;
          word = ref_model.dl_words.pop_front();
          if (dl_beat != word) begin
            fail($sformatf(
                 "delay line word differs: last %0d/%0d late %0d/%0d keep %0s data %0s",
                 dl_beat.last,
                 word.last,
                 dl_beat.late_err,
                 word.late_err,
                 (dl_beat.keep == word.keep) ? "same" : "differs",
                 (dl_beat.data == word.data) ? "same" : "differs"
                 ));
          end
        end
        dl_last_q.push_back(dl_beat.last);
        dl_push_cycle.push_back(cycle);
      end
      if (dl_pop_now != 0) begin
        if (dl_last_q.pop_front()) dl_frames_popped++;
        void'(dl_push_cycle.pop_front());
      end
      dl_count = dl_count + int'(dl_push) - dl_pop_now;

      // Header results leave after the header path
      if (slot.kind == SLOT_FRAME) hrf_ready_at.push_back(cycle + RESULT_LAT);
      if (hrf_pop_now != 0) begin
        void'(hrf_ready_at.pop_front());
        hrf_popped++;
      end

      // ---------------------------------------------------------------------
      // Events, each within a few cycles of the beat that decided it
      // ---------------------------------------------------------------------
      dut_events[EV_FRAME] += int'(events.rx_frame);
      dut_events[EV_SB_ERR] += int'(events.rx_sb_err);
      dut_events[EV_RUNT] += int'(events.rx_runt);
      dut_events[EV_GIANT] += int'(events.rx_giant);
      dut_events[EV_BAD_KEEP] += int'(events.rx_bad_keep);
      dut_events[EV_SOF_ABORT] += int'(events.rx_sof_abort);
      dut_events[EV_DISCARD] += int'(events.rx_discard);
      if ({events.truncated, events.parse_err, events.inserted, events.hop_exceeded,
           events.mtu_exceeded, events.tel_mismatch, events.tx_frame, events.rpt_sent,
           events.rpt_drop_token, events.rpt_drop_full, events.rpt_drop_off} != '0) begin
        fail("event outside the receive fields");
      end
      for (int i = 0; i < NUM_EVENTS; i++) begin
        while (lo_index[i] < ref_model.events[i].size() &&
               ref_model.events[i][lo_index[i]] <= cycle - EVENT_LATE) begin
          lo_index[i]++;
        end
        while (hi_index[i] < ref_model.events[i].size() &&
               ref_model.events[i][hi_index[i]] <= cycle - EVENT_EARLY) begin
          hi_index[i]++;
        end
        if (dut_events[i] < lo_index[i] || dut_events[i] > hi_index[i]) begin
          fail($sformatf(
               "event %s count %0d outside %0d to %0d",
               event_name(
                   i
               ),
               dut_events[i],
               lo_index[i],
               hi_index[i]
               ));
        end
      end

      // ---------------------------------------------------------------------
      // Register bus
      // ---------------------------------------------------------------------
      if (rb_expect) begin
        if (rb_rsp.ack != rb_expect_ack) begin
          fail($sformatf("register ack %0d, expected %0d", rb_rsp.ack, rb_expect_ack));
        end else if (rb_rsp.err) begin
          fail("register access refused");
        end else if (rb_expect_read && rb_expect_ack && rb_rsp.rdata != 32'(rb_expect_data)) begin
          fail($sformatf("register read %0d, expected %0d", rb_rsp.rdata, rb_expect_data));
        end
      end else if (rb_rsp.ack) begin
        fail("register response without a request");
      end
      rb_expect = rb_req.valid;
      rb_expect_ack = rb_req.valid && (rb_req.addr == ADDR_RUNT || rb_req.addr == ADDR_GIANT);
      rb_expect_read = !rb_req.write;
      rb_expect_data = (rb_req.addr == ADDR_RUNT) ? model_runt : model_giant;
      if (rb_req.valid && rb_req.write && rb_req.addr == ADDR_RUNT) begin
        model_runt = int'(rb_req.wdata[LEN_W-1:0]);
      end
      if (rb_req.valid && rb_req.write && rb_req.addr == ADDR_GIANT) begin
        model_giant = int'(rb_req.wdata[LEN_W-1:0]);
      end
    end

    // History for the next cycle's flow-control checks
    special_past = 1'b0;
    if (ref_model.special_at.size() != 0 && ref_model.special_at[$] == cycle) begin
      special_past = 1'b1;
    end
    starve_past = 1'b0;
    long_past   = 1'b0;
    foreach (held_cycle[i]) begin
      if (held_long[i]) long_past = 1'b1;
      if (cycle + 1 - held_cycle[i] >= MAINT_WAIT + 1) starve_past = 1'b1;
    end
    sweep_past     = sweep_active;
    rst_past       = rst_n;
    dl_past        = dl_count;
    hrf_claim_past = ref_model.frames_started - hrf_popped;

    // Delay line count seen by the design, a register like the FIFO's
    dl_used <= 9'(dl_count);
    cycle++;
    if (accepted || !s_tvalid) begin
      beat_shown = 1'b0;
    end
  end


  // ===========================================================================
  // Limit changes while the input is idle
  // ===========================================================================
  task automatic change_limits();
    rb_req_t request;
    hold_traffic = 1'b1;
    while (beat_shown || in_reset || !rst_n) @(posedge clk);
    repeat (8) @(posedge clk);
    if (in_reset || !rst_n) begin
      hold_traffic = 1'b0;
      return;
    end
    request       = '0;
    request.valid = 1'b1;
    request.write = 1'b1;
    request.addr  = ADDR_RUNT;
    request.wdata = 32'(rng.chance(50) ? 1 + rng.below(400) : RUNT_RESET);
    rb_writes.push_back(request);
    request.write = 1'b0;
    rb_writes.push_back(request);
    request.write = 1'b1;
    request.addr  = ADDR_GIANT;
    request.wdata = 32'(rng.chance(50) ? 64 + rng.below(1500) : GIANT_RESET);
    rb_writes.push_back(request);
    request.write = 1'b0;
    rb_writes.push_back(request);
    while (rb_writes.size() != 0) @(posedge clk);
    repeat (4) @(posedge clk);
    if (rst_n && !in_reset) begin
      ref_model.runt_limit  = model_runt;
      ref_model.giant_limit = model_giant;
      limit_writes++;
    end
    hold_traffic = 1'b0;
  endtask

  // Limits written while the input is idle
  task automatic write_limits(input int runt, input int giant);
    rb_req_t request;
    request       = '0;
    request.valid = 1'b1;
    request.write = 1'b1;
    request.addr  = ADDR_RUNT;
    request.wdata = 32'(runt);
    rb_writes.push_back(request);
    request.addr  = ADDR_GIANT;
    request.wdata = 32'(giant);
    rb_writes.push_back(request);
    while (rb_writes.size() != 0) @(posedge clk);
    repeat (4) @(posedge clk);
    ref_model.runt_limit  = model_runt;
    ref_model.giant_limit = model_giant;
    limit_writes++;
  endtask

  // ===========================================================================
  // Run
  // ===========================================================================
  initial begin
    longint unsigned seed;

    errors = 0;
    if (!$value$plusargs("mode=%s", mode_name)) mode_name = "random";
    seed            = run_seed();
    rng             = new(seed);
    ref_model       = new();
    run_cycles      = max_cycles(40000);
    watchdog        = run_cycles + 20000;

    gap_in_pct      = 20;
    gap_between_pct = 40;
    error_pct       = 30;
    maint_pct       = 3;
    long_pct        = 40;
    dl_pop_pct      = 90;
    hrf_pop_pct     = 90;
    reset_per_mille = 0;
    short_frames    = 0;
    case (mode_name)
      "directed": begin
        mode      = MODE_DIRECTED;
        maint_pct = 0;
      end
      "random": mode = MODE_RANDOM;
      "fullrate": begin
        mode            = MODE_FULLRATE;
        gap_in_pct      = 0;
        gap_between_pct = 0;
        error_pct       = 5;
        maint_pct       = 10;
        dl_pop_pct      = 100;
        hrf_pop_pct     = 100;
        short_frames    = 1;
      end
      "pressure": begin
        mode            = MODE_PRESSURE;
        gap_in_pct      = 0;
        gap_between_pct = 5;
        dl_pop_pct      = 35;
        hrf_pop_pct     = 2;
        short_frames    = 1;
      end
      "linerate": begin
        mode            = MODE_LINERATE;
        gap_in_pct      = 0;
        gap_between_pct = 0;
        error_pct       = 0;
        maint_pct       = 0;
        dl_pop_pct      = 100;
        hrf_pop_pct     = 100;
        sweep_length    = 60;
      end
      "reset": begin
        mode            = MODE_RESET;
        reset_per_mille = 4;
        gap_in_pct      = 10;
        gap_between_pct = 10;
      end
      default: begin
        $display("ERROR unknown mode %s", mode_name);
        $finish;
      end
    endcase
    $display("tb_rx: mode %s seed %0d cycles %0d", mode_name, seed, run_cycles);

    // Reset from random state, with traffic already offered
    cycle         = 0;
    rst_n         = 1'b0;
    in_reset      = 1'b1;
    reset_end     = 3;
    sweep_left    = 0;
    generate_on   = 1'b1;
    hold_traffic  = 1'b0;
    beat_shown    = 1'b0;
    frame_open_tx = 1'b0;
    maint_pending = 1'b0;
    long_slot_at  = -10;
    rst_past      = 1'b1;
    model_runt    = RUNT_RESET;
    model_giant   = GIANT_RESET;
    rb_req        = '0;
    if (mode == MODE_DIRECTED) push_directed();

    fork
      begin
        while (cycle < longint'(run_cycles) && generate_on) begin
          @(posedge clk);
          if (mode == MODE_RANDOM && rng.below(4000) == 0) change_limits();
        end
      end
      begin
        while (cycle < longint'(watchdog)) @(posedge clk);
        fail("watchdog expired");
        $finish;
      end
    join_any
    disable fork;
    if (mode == MODE_DIRECTED) begin
      while (tx_queue.size() != 0 || beat_shown) @(posedge clk);
      repeat (8) @(posedge clk);
      write_limits(RUNT_RESET, (1 << LEN_W) - 1);
      push_oversize();
      while (tx_queue.size() != 0 || beat_shown) @(posedge clk);
    end

    // Drain: no new traffic, all results popped
    generate_on = 1'b0;
    while (frame_open_tx || beat_shown || tx_queue.size() != 0) begin
      if (!beat_shown && tx_queue.size() == 0) begin
        push_frame(64, 1'b0, 1'b0, 1'b0, 1'b0, 0);
      end
      @(posedge clk);
    end
    reset_per_mille = 0;
    maint_pct       = 0;
    dl_pop_pct      = 100;
    hrf_pop_pct     = 100;
    repeat (DRAIN_CYCLES) @(posedge clk);
    finish_checks();
    $finish;
  end

  // ===========================================================================
  // End of test
  // ===========================================================================
  task automatic finish_checks();
    if (ref_model.slot_at.size() != 0) fail("expected slots never seen");
    if (ref_model.dl_words.size() != 0) begin
      fail($sformatf("%0d delay line words never written", ref_model.dl_words.size()));
    end
    for (int i = 0; i < NUM_EVENTS; i++) begin
      if (dut_events[i] != ref_model.events[i].size()) begin
        fail($sformatf(
             "event %s total %0d, expected %0d",
             event_name(
                 i
             ),
             dut_events[i],
             ref_model.events[i].size()
             ));
      end
    end
    if (maint_pending || held_cycle.size() != 0) fail("maintenance request left over");
    if (hrf_ready_at.size() != 0 || dl_count != 0) fail("results or beats left over");

    // The run must have met the cases it exists for
    require(ref_model.count_frames > 0, "frames");
    case (mode)
      MODE_DIRECTED, MODE_RANDOM: begin
        require(ref_model.count_abort_early > 0, "abort before the slot");
        require(ref_model.count_abort_late > 0, "abort after the slot");
        require(ref_model.count_special > 0, "one-beat frame behind a one-beat abort");
        require(ref_model.count_empty > 0, "empty one-beat frame");
        require(ref_model.count_zero_end > 0, "empty last beat");
        require(ref_model.count_bad_late > 0, "late error");
        require(ref_model.count_giant > 0, "giant frame");
        if (mode == MODE_DIRECTED) begin
          require(ref_model.count_oversize >= 8, "frames past the largest length");
        end
        require(ref_model.count_runt > 0, "runt frame");
        require(ref_model.count_sb_err > 0, "sideband error");
        require(ref_model.count_discard > 0, "discarded beat");
        if (mode == MODE_RANDOM) begin
          require(maint_long_count > 0 && maint_short_count > 0, "maintenance slots");
          require(limit_writes > 0, "limit changes");
        end
      end
      MODE_FULLRATE: begin
        require(maint_long_count > 0 && maint_short_count > 0, "maintenance slots");
        require(longint'(maint_lat_max) >= MAINT_WAIT + SLOT_LAT, "a starved maintenance request");
      end
      MODE_RESET: begin
        require(reset_count > 2 && resets_mid_frame > 0, "resets in mid-frame");
      end
      MODE_LINERATE: begin
        require(sweep_length > 300, "length sweep");
        if (accepted_beats != offered_cycles) begin
          fail($sformatf(
               "line rate not held: %0d beats in %0d offered cycles", accepted_beats, offered_cycles
               ));
        end
      end
      default: ;
    endcase

    $display("tb_rx: %0d cycles, %0d frames, %0d beats, %0d discarded", cycle,
             ref_model.count_frames, accepted_beats, ref_model.count_discard);
    $display("tb_rx: aborts %0d early %0d late, %0d deferred, %0d empty, %0d empty last",
             ref_model.count_abort_early, ref_model.count_abort_late, ref_model.count_special,
             ref_model.count_empty, ref_model.count_zero_end);
    $display(
        "tb_rx: maintenance %0d short %0d long, longest latency %0d, resets %0d (%0d mid-frame)",
        maint_short_count, maint_long_count, maint_lat_max, reset_count, resets_mid_frame);
    $display("tb_rx: input accepted %0d of %0d offered cycles (%0.2f%%)", accepted_beats,
             offered_cycles,
             (offered_cycles == 0) ? 0.0 : 100.0 * real'(accepted_beats) / real'(offered_cycles));
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("ERROR %0d checks failed", errors);
    end
  endtask

  function automatic string event_name(input int index);
    event_e value;
    value = event_e'(index);
    return value.name();
  endfunction

  task automatic require(input bit met, input string what);
    if (!met) fail($sformatf("case never reached: %s", what));
  endtask

endmodule
