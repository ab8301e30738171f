// ============================================================================
// tb_test_rate.svh : throughput at random lengths to 9,216 bytes
// ============================================================================

  localparam real TARGET_GBPS = 200.0;

  // Back-to-back frames with twelve inserted words each, output always ready
  task test_throughput_random();
    tb_frame pending[$];
    int      next;
    int      modeled;
    int      short_insertions;
    standard_setup("throughput_random");
    env.begin_phase("random_lengths");
    env.mac.ready_pct = 100;
    modeled = env.frames_modeled;

    // The queue is kept topped up so the input never waits for the testbench
    while ((next < frame_count || env.tm.queue.size() > 0) && !stop_request) begin
      while (next < frame_count && env.tm.queue.size() < 8) begin
        tb_frame frame = make_frame(next++);
        env.tm.push(frame);
        pending.push_back(frame);
      end
      while (pending.size() > 0 && env.frames_modeled - modeled > 0) begin
        tb_frame frame = pending.pop_front();
        modeled++;
        if (frame.exp_words != FULL_INSERTION) short_insertions++;
      end
      @(tick);
    end
    wait_quiet();
    while (pending.size() > 0 && env.frames_modeled - modeled > 0) begin
      tb_frame frame = pending.pop_front();
      modeled++;
      if (frame.exp_words != FULL_INSERTION) short_insertions++;
    end

    env.report_phase();
    if (short_insertions != 0 || pending.size() != 0) begin
      tb_error($sformatf("%0d frames modeled without twelve inserted words, %0d not modeled",
                         short_insertions, pending.size()));
    end
    if (env.throughput_gbps() < TARGET_GBPS) begin
      tb_error($sformatf("random-length throughput %0.2f Gb/s below %0.0f", env.throughput_gbps(),
                         TARGET_GBPS));
    end
    if (env.frames_checked != frame_count || env.out_frames != frame_count ||
        env.frames_lost != 0 || env.tm.beats_accepted == 0) begin
      tb_error($sformatf("random lengths: %0d of %0d frames checked, %0d lost",
                         env.frames_checked, frame_count, env.frames_lost));
    end
    finish();
  endtask
