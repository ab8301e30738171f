// ============================================================================
// tb_test_hyst.svh : hysteresis entry writes racing frames
// ============================================================================

  // ==========================================================================
  // Hysteresis entries
  // ==========================================================================
  localparam int TABLE_HYST = 6;
  localparam int HYST_HIGH_BIT32 = 0;
  localparam int HYST_LOW_BIT32 = 1;
  localparam int HYST_DEPTH = 2;
  localparam int HYST_ENABLE = 3;
  localparam int HYST_STATE = 4;
  localparam int HYST_QUEUES = 4;
  localparam bit [5:0] HYST_SWING_QUEUE = 6'd1;
  localparam bit [5:0] HYST_STEADY_QUEUE = 6'd2;
  localparam longint HYST_DEPTH_HIGH = 3000;
  localparam longint HYST_DEPTH_LOW = 100;
  localparam longint HYST_DEPTH_STEADY = 1000;
  localparam int HYST_MIN_REPORTS = 40;

  bit hyst_feeding;

  function void hyst_write(bit [5:0] queue_id, longint high, longint low, bit depth, bit enable,
                           bit state);
    int unsigned words[17];
    foreach (words[k]) words[k] = 0;
    words[0]                  = 32'(high);
    words[1]                  = 32'(low);
    words[2][HYST_HIGH_BIT32] = high[32];
    words[2][HYST_LOW_BIT32]  = low[32];
    words[2][HYST_DEPTH]      = depth;
    words[2][HYST_ENABLE]     = enable;
    words[2][HYST_STATE]      = state;
    tb_prog_table_write(TABLE_HYST, 0, int'(queue_id), words, 3);
  endfunction

  // The race frames in turn over four queues. Frames of the swing queue
  // alternate between a deep and a shallow dequeue depth, so with its entry
  // enabled every one of them crosses, and the steady queue always sees the
  // same depth. The traffic manager is kept one frame per cycle.
  task hyst_feed();
    int next = 0;
    while (hyst_feeding && !stop_request) begin
      while (env.tm.queue.size() < 4) begin
        tb_frame frame = make_frame(next % frame_count);
        frame.qid = 6'(next % HYST_QUEUES);
        if (frame.qid == HYST_SWING_QUEUE) begin
          frame.deq_depth = 21'(((next / HYST_QUEUES) % 2 == 0) ? HYST_DEPTH_HIGH : HYST_DEPTH_LOW);
        end else if (frame.qid == HYST_STEADY_QUEUE) begin
          frame.deq_depth = 21'(HYST_DEPTH_STEADY);
        end
        env.tm.push(frame);
        next++;
      end
      @(tick);
    end
  endtask

  // ==========================================================================
  // Hysteresis writes racing the frames that use them
  // ==========================================================================
  // One flow, so after its first frame only crossings are reported. Each
  // command rewrites the entry of a queue whose frames arrive every fourth
  // cycle during the command, and the first frame of that queue behind the
  // slot shows the new entry: the enable, the forced state, the metric, bit
  // 32 of both thresholds, and thresholds equal to the metric.
  task test_race_hyst();
    int unsigned ops [16];
    int unsigned data[ 4];
    int unsigned reports;
    race_setup();
    for (int collector = 0; collector < 4; collector++) begin
      bit [15:0] base_addr = REG_RPT_BASE + 16'(collector) * REG_RPT_STRIDE;
      for (int word = 0; word < 11; word++) begin
        reg_write(base_addr + 16'(4 * word), 32'(tb_meta(
                  -1, $sformatf("template%0d_%0d", collector, word), 0)));
      end
      reg_write(base_addr + REG_RPT_RATE, 32'hFFFF_FFFF);
      reg_write(base_addr + REG_RPT_BURST, 32'hFF);
    end
    reg_write(REG_FW_HASH_SEL, 32'h8000_0000 | SOURCE_DST);
    reg_write(REG_FW_TIME_SHIFT, 32'd4);

    // The last stage turns on the flow watch towards collector 3
    tb_prog_clear();
    foreach (ops[k]) ops[k] = 0;
    ops[0] = tb_prog_op(9, 0, tb_prog_opnd(1, 0), tb_prog_opnd(1, 1), 0);
    tb_prog_program(5, 4, ops, 0, 0);
    tb_prog_stage_enable(5, 1);
    data = '{32'hF00, 32'hB00, 0, 0};
    tb_prog_stage_default(5, 4, data);
    hyst_write(HYST_SWING_QUEUE, 2000, 500, 1'b1, 1'b1, 1'b0);
    hyst_write(HYST_STEADY_QUEUE, 64'h1_0000_0000, 0, 1'b0, 1'b1, 1'b0);
    send_program();
    reg_write(REG_CTRL, 32'h3);
    reports = env.reports_checked;

    race_begin();
    race_feeding = 1'b0;
    hyst_feeding = 1'b1;
    fork
      hyst_feed();
    join_none
    race_cycles(60);

    // Swing queue off, then on in the high state with the thresholds at
    // the two depths
    hyst_write(HYST_SWING_QUEUE, 2000, 500, 1'b1, 1'b0, 1'b0);
    race_send();
    race_cycles(40);
    hyst_write(HYST_SWING_QUEUE, HYST_DEPTH_HIGH, HYST_DEPTH_LOW, 1'b1, 1'b1, 1'b1);
    race_send();
    race_cycles(40);

    // Steady queue on latency with a high threshold of one: one upward
    // crossing, then it stays high
    hyst_write(HYST_STEADY_QUEUE, 1, 0, 1'b0, 1'b1, 1'b0);
    race_send();
    race_cycles(30);

    // Swing queue on latency with both thresholds at 2^32 in the high state:
    // one downward crossing, then quiet
    hyst_write(HYST_SWING_QUEUE, 64'h1_0000_0000, 64'h1_0000_0000, 1'b0, 1'b1, 1'b1);
    race_send();
    race_cycles(40);

    // Back on depth from the low state
    hyst_write(HYST_SWING_QUEUE, 2000, 500, 1'b1, 1'b1, 1'b0);
    race_send();
    race_cycles(60);

    hyst_feeding = 1'b0;
    @(tick);
    race_end();

    // Entries as the frames left them, state included
    read_table(TABLE_HYST, 0, int'(HYST_SWING_QUEUE), 3);
    read_table(TABLE_HYST, 0, int'(HYST_STEADY_QUEUE), 3);
    if (env.reports_checked - reports < HYST_MIN_REPORTS) begin
      tb_error($sformatf("only %0d reports checked, at least %0d expected",
                         env.reports_checked - reports, HYST_MIN_REPORTS));
    end
    race_finish();
  endtask
