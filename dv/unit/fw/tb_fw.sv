// =============================================================================
// tb_fw.sv : unit testbench of the flow watch
// =============================================================================

module tb_fw;

  import mi_pkg::*;
  import mi_tb_pkg::*;
  import mi_fw_ref_pkg::*;
  import tb_fw_env_pkg::*;

  // ===========================================================================
  // Clock, watchdog and DUT
  // ===========================================================================
  logic                     clk;
  logic                     rst_n;
  logic        [TIME_W-1:0] time_ns;
  hp_slot_t                 slot_in;
  logic                     fw_enable;
  logic                     sink;
  logic                     report;
  logic        [ RSN_W-1:0] reasons;
  logic        [       1:0] collector;
  maint_t                   maint_out;
  rb_req_t                  rb_req;
  rb_rsp_t                  rb_rsp;
  logic                     sweep_active;
  logic        [      13:0] sweep_addr;
  ecc_event_t               ecc;

  int unsigned              cycle;
  int unsigned              cycle_limit;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    if (cycle > cycle_limit) begin
      $fatal(1, "watchdog: no completion after %0d cycles", cycle);
    end
  end

  mi_fw u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_time_ns     (time_ns),
      .i_slot        (slot_in),
      .i_fw_enable   (fw_enable),
      .i_sink        (sink),
      .o_report      (report),
      .o_reasons     (reasons),
      .o_collector   (collector),
      .o_maint       (maint_out),
      .i_rb_req      (rb_req),
      .o_rb_rsp      (rb_rsp),
      .i_sweep_active(sweep_active),
      .i_sweep_addr  (sweep_addr),
      .o_ecc         (ecc)
  );

  // ===========================================================================
  // Checks
  // ===========================================================================
  fw_env       env;
  string       mode;
  int unsigned errors;
  int unsigned frames;
  int unsigned table_slots;
  int unsigned ecc_checks;
  int unsigned reg_checks;
  expect_t     pipe        [$];
  ecc_t        ecc_expected[$];

  task automatic check_result(input expect_t e);
    if (report !== e.report || reasons !== RSN_W'(e.reasons)) begin
      $display("ERROR cycle %0d: slot %0d report %b reasons %b, expected %b %b", cycle, e.tag,
               report, reasons, e.report, e.reasons);
      errors++;
    end
    if (e.frame) begin
      frames++;
      if (e.report && collector !== e.collector) begin
        $display("ERROR cycle %0d: slot %0d collector %0d, expected %0d", cycle, e.tag, collector,
                 e.collector);
        errors++;
      end
    end
    if (e.maint && (e.table_id == TBL_FW_REC || e.table_id == TBL_FW_QUEUE)) begin
      table_slots++;
      if (maint_out.done !== e.done || maint_out.op !== e.op ||
          maint_out.table_id !== e.table_id || 32'(maint_out.index) != e.index) begin
        $display("ERROR cycle %0d: slot %0d table slot done %b op %0d table %0d index %0d", cycle,
                 e.tag, maint_out.done, maint_out.op, maint_out.table_id, maint_out.index);
        errors++;
      end
      if (e.check_data && maint_out.data !== e.data) begin
        $display("ERROR cycle %0d: slot %0d read data %h, expected %h", cycle, e.tag,
                 maint_out.data[95:0], e.data[95:0]);
        errors++;
      end
      if (e.done && e.op != MOP_WRITE &&
          (maint_out.ecc_single !== e.single || maint_out.ecc_double !== e.double_error)) begin
        $display("ERROR cycle %0d: slot %0d ECC flags %b%b, expected %b%b", cycle, e.tag,
                 maint_out.ecc_single, maint_out.ecc_double, e.single, e.double_error);
        errors++;
      end
    end
  endtask

  // Error events are checked in order, whatever their cycle
  task automatic check_ecc();
    ecc_t want;
    if (!(ecc.corrected || ecc.uncorrected)) begin
      return;
    end
    if (ecc_expected.size() == 0) begin
      $display("ERROR cycle %0d: unexpected ECC event %b%b at word %0d", cycle, ecc.corrected,
               ecc.uncorrected, ecc.addr);
      errors++;
      return;
    end
    want = ecc_expected.pop_front();
    ecc_checks++;
    if (ecc.corrected !== want.corrected || ecc.uncorrected !== want.uncorrected ||
        ecc.addr !== want.addr || ecc.syndrome !== want.syndrome) begin
      $display("ERROR cycle %0d: ECC event %b%b word %0d syndrome %h, expected %b%b %0d %h", cycle,
               ecc.corrected, ecc.uncorrected, ecc.addr, ecc.syndrome, want.corrected,
               want.uncorrected, want.addr, want.syndrome);
      errors++;
    end
  endtask

  task automatic check_response(input item_t item);
    reg_checks++;
    if (rb_rsp.ack !== item.rsp_ack || rb_rsp.err !== 1'b0 ||
        (item.check_rsp_data && rb_rsp.rdata !== item.rsp_data)) begin
      $display("ERROR cycle %0d: register response ack %b err %b data %h, expected %b %h", cycle,
               rb_rsp.ack, rb_rsp.err, rb_rsp.rdata, item.rsp_ack, item.rsp_data);
      errors++;
    end
  endtask

  // ===========================================================================
  // Program runner
  // ===========================================================================
  // Each cycle first checks the slot driven LAT cycles ago, then drives the
  // next one.
  task automatic run_cycle(input item_t item);
    @(negedge clk);
    cycle++;
    if (pipe.size() == LAT) begin
      check_result(pipe.pop_front());
    end
    check_ecc();
    if (item.check_rsp) begin
      check_response(item);
    end
    // mi_tmd shows the sink outcome of a slot one cycle before the output
    sink = (pipe.size() == LAT - 1) && pipe[0].sink;
    time_ns   = item.now;
    slot_in   = item.slot;
    fw_enable = item.fw_enable;
    rb_req    = item.rb;
    pipe.push_back(item.expected);
    if (item.ecc.valid) begin
      ecc_expected.push_back(item.ecc);
    end
  endtask

  // Flips code bits of one record in the RAM
  task automatic inject(input item_t item);
    for (int b = 0; b < REC_CODE_W; b++) begin
      if (item.flips[b]) begin
        u_dut.u_rec.u_ram.g_flop.mem[item.word][item.record*REC_CODE_W+b] =
            ~u_dut.u_rec.u_ram.g_flop.mem[item.word][item.record*REC_CODE_W+b];
      end
    end
  endtask

  // Slots in flight are lost. Registers answer from the first cycle after
  // reset, and slots follow the sweep.
  task automatic reset_and_sweep(input item_t item);
    @(negedge clk);
    cycle++;
    rst_n = 1'b0;
    slot_in.kind = SLOT_EMPTY;
    sink = 1'b0;
    rb_req = '0;
    sweep_active = 1'b0;
    repeat (item.reset_cycles) begin
      @(negedge clk);
      cycle++;
    end
    rst_n = 1'b1;
    pipe.delete();
    ecc_expected.delete();
    for (int i = 0; i < SWEEP_WORDS; i++) begin
      sweep_active = 1'b1;
      sweep_addr = 14'(i);
      rb_req = '0;
      if (item.check_rsp && i == 0) begin
        rb_req = '{valid: 1'b1, write: 1'b1, addr: 16'h0538, wdata: 32'h5A};
      end else if (item.check_rsp && i == 1) begin
        rb_req = '{valid: 1'b1, write: 1'b0, addr: 16'h0538, wdata: 32'h0};
        if (rb_rsp.ack !== 1'b1) begin
          $display("ERROR: register write in the first cycle after reset not acknowledged");
          errors++;
        end
      end else if (item.check_rsp && i == 2) begin
        if (rb_rsp.ack !== 1'b1 || rb_rsp.rdata !== 32'h5A) begin
          $display("ERROR: register read after reset returns %h", rb_rsp.rdata);
          errors++;
        end
      end
      @(negedge clk);
      cycle++;
      time_ns = time_ns + 3;
    end
    sweep_active = 1'b0;
    sweep_addr = '0;
    rb_req = '0;
  endtask

  task automatic run_program();
    item_t item;
    while (env.items.size() > 0) begin
      item = env.items.pop_front();
      case (item.kind)
        IT_INJECT: inject(item);
        IT_RESET:  reset_and_sweep(item);
        default:   run_cycle(item);
      endcase
    end
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================
  initial begin
    int unsigned phases;
    int unsigned phase_cycles;
    expect_t     unused;

    mi_model_check_sizes();
    mi_dpi_reset();
    env = new(run_seed());
    errors = 0;
    frames = 0;
    table_slots = 0;
    ecc_checks = 0;
    reg_checks = 0;
    cycle = 0;
    cycle_limit = max_cycles(3_000_000);
    if (!$value$plusargs("mode=%s", mode)) begin
      mode = "random";
    end
    if (!$value$plusargs("phases=%d", phases)) begin
      phases = 6;
    end
    if (!$value$plusargs("phase_cycles=%d", phase_cycles)) begin
      phase_cycles = 4000;
    end

    rst_n = 1'b0;
    time_ns = '0;
    slot_in = '0;
    fw_enable = 1'b1;
    sink = 1'b0;
    rb_req = '0;
    sweep_active = 1'b0;
    sweep_addr = '0;

    env.q_reset(3, 1'b0);
    env.reset_values();
    run_program();

    case (mode)
      "directed": begin
        env.register_map();
        env.directed();
        run_program();
      end
      "random", "b2b", "ecc": begin
        if (mode == "b2b") begin
          env.watched_pct = 80;
          env.skipped_pct = 4;
          env.maint_pct   = 12;
        end
        if (mode == "ecc") begin
          env.inject_pct = 20;
        end
        for (int p = 0; p < phases; p++) begin
          env.random_phase(phase_cycles);
          run_program();
        end
      end
      "reset": begin
        for (int p = 0; p < phases; p++) begin
          env.random_phase(phase_cycles / 2 + env.rng.below(phase_cycles));
          env.q_reset(1 + env.rng.below(4), 1'b1);
          // Slots in the first cycles after the sweep
          unused = env.q_slot(env.frame_stim(env.flows[0], 0, 0, 0));
          unused = env.q_slot(
              env.maint_stim(MOP_READ, TBL_FW_REC, env.model.record_index(env.flows[1]), '0));
          run_program();
        end
        env.random_phase(phase_cycles);
        run_program();
      end
      default: begin
        $display("ERROR: unknown mode %s", mode);
        errors++;
      end
    endcase
    env.q_drain();
    run_program();

    // What the checks saw
    if (mode != "directed") begin
      for (int r = 0; r <= RSN_SINK; r++) begin
        if (env.reason_count[r] == 0) begin
          $display("ERROR: reason %0d never raised", r);
          errors++;
        end
      end
    end
    if (ecc_expected.size() != 0) begin
      $display("ERROR: %0d expected ECC events never came", ecc_expected.size());
      errors++;
    end
    if (mode == "ecc" && (env.injections == 0 || ecc_checks == 0)) begin
      $display("ERROR: no error was injected and seen");
      errors++;
    end
    if (mode == "reset" && env.resets < 2) begin
      $display("ERROR: no reset under traffic");
      errors++;
    end
    if (mi_dpi_model_errors() != 0) begin
      $display("ERROR: the C model found %0d inconsistencies", mi_dpi_model_errors());
      errors++;
    end
    errors += env.errors;

    $display("tb_fw: mode %s, %0d frames, %0d table slots, %0d register responses", mode, frames,
             table_slots, reg_checks);
    $display("tb_fw: %0d ECC events checked, %0d injections, %0d directed checks, %0d resets",
             ecc_checks, env.injections, env.directed_checks, env.resets);
    $display("tb_fw: %0d disagreements of the two references", env.disagreements);
    $display(
        "tb_fw: reasons latency %0d depth %0d new %0d evict %0d refresh %0d up %0d down %0d sink %0d",
        env.reason_count[0], env.reason_count[1], env.reason_count[2], env.reason_count[3],
        env.reason_count[4], env.reason_count[5], env.reason_count[6], env.reason_count[7]);
    if (errors == 0 && frames > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("ERROR: %0d errors in %0d cycles", errors, cycle);
    end
    $finish;
  end

endmodule
