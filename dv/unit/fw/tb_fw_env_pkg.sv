// =============================================================================
// tb_fw_env_pkg.sv : flow watch stimulus programs and their expectations
// =============================================================================

package tb_fw_env_pkg;

  import mi_pkg::*;
  import mi_tb_pkg::*;
  import mi_fw_ref_pkg::*;

  localparam int LAT = FW_LAT;
  localparam int IDLE_FLIGHT = LAT + 3;
  localparam int HOT_FLOWS = 24;
  localparam int HOT_QUEUES = 4;
  localparam int SEARCH_FLOWS = 1500;
  localparam int SWEEP_CYCLE_NS = 3;

  `include "mi_model_dpi.svh"

  // Registers of the C model
  localparam logic [31:0] REG_CTRL = 32'h0008;
  localparam logic [31:0] REG_LAT_DELTA = 32'h0538;
  localparam logic [31:0] REG_TBL_CMD = 32'h0300;
  localparam logic [31:0] REG_TBL_INDEX = 32'h0304;
  localparam logic [31:0] REG_TBL_STATUS = 32'h0308;
  localparam logic [31:0] REG_TBL_WDATA = 32'h0340;
  localparam logic [31:0] REG_TBL_RDATA = 32'h03A0;
  localparam int RAM_FLOW = 30;
  localparam logic [31:0] REG_ECC_FLOW = 32'h0A00 + 32'(16 * RAM_FLOW);
  localparam int STATUS_CORR = 2;
  localparam int STATUS_UNCORR = 3;
  localparam int STATUS_ERROR = 4;

  // ===========================================================================
  // Program items
  // ===========================================================================
  // Every item but an injection is one cycle on the DUT. The model runs each
  // slot when it is queued, so the queue order is the serial order.
  typedef enum int {
    IT_CYCLE,
    IT_INJECT,
    IT_RESET
  } item_e;

  typedef enum int {
    ST_EMPTY,
    ST_FRAME,
    ST_MAINT
  } stim_kind_e;

  typedef struct {
    stim_kind_e       kind;
    frame_t           frame;
    longint unsigned  latency;
    rx_flags_t        rx;
    bit               truncated;
    bit               parse_err;
    bit               ctrl_enable;
    logic [1:0]       collector;
    bit               sink;
    bit               global_enable;
    maint_op_e        op;
    table_e           table_id;
    int unsigned      index;
    logic [2:0][31:0] data;
  } stim_t;

  typedef struct {
    bit                      frame;
    bit                      sink;
    bit                      report;
    logic [7:0]              reasons;
    logic [1:0]              collector;
    bit                      maint;
    bit                      done;
    maint_op_e               op;
    table_e                  table_id;
    int unsigned             index;
    bit                      check_data;
    logic [MAINT_DATA_W-1:0] data;
    bit                      single;
    bit                      double_error;
    int                      tag;
  } expect_t;

  typedef struct {
    item_e                 kind;
    hp_slot_t              slot;
    bit                    fw_enable;
    logic [TIME_W-1:0]     now;
    expect_t               expected;
    ecc_t                  ecc;
    rb_req_t               rb;
    bit                    check_rsp;
    bit                    rsp_ack;
    logic [31:0]           rsp_data;
    bit                    check_rsp_data;
    int unsigned           word;
    int unsigned           record;
    logic [REC_CODE_W-1:0] flips;
    int unsigned           reset_cycles;
  } item_t;

  typedef struct {
    bit          sel_valid[FW_HASH_CONT];
    int unsigned sel_cont[FW_HASH_CONT];
    int unsigned lat_shift;
    int unsigned depth_shift;
    int unsigned lat_delta;
    int unsigned depth_delta;
    int unsigned refresh;
    int unsigned time_shift;
  } config_t;

  function automatic logic [7:0] bits_of(input int a, input int b = -1);
    logic [7:0] value;
    value = '0;
    value[a] = 1'b1;
    if (b >= 0) value[b] = 1'b1;
    return value;
  endfunction

  // ===========================================================================
  // Environment
  // ===========================================================================
  class fw_env;
    mi_tb_random     rng;
    fw_model         model;
    item_t           items                     [         $];
    longint unsigned now;
    int unsigned     slots;
    int unsigned     last_access[int unsigned];
    int              next_tag;
    int unsigned     errors;
    int unsigned     directed_checks;
    int unsigned     injections;
    int unsigned     resets;
    int unsigned     reason_count              [         8];
    int unsigned     sink_pct;
    int unsigned     disagreements;

    hv_t             flows                     [         $];
    int unsigned     hot_queues                [HOT_QUEUES];
    int unsigned     watched_pct;
    int unsigned     skipped_pct;
    int unsigned     maint_pct;
    int unsigned     inject_pct;
    int unsigned     time_step_max;

    function new(input longint unsigned seed);
      rng = new(seed);
      model = new();
      now = rng.next() >> 8;
      slots = 0;
      next_tag = 0;
      errors = 0;
      directed_checks = 0;
      injections = 0;
      resets = 0;
      foreach (reason_count[r]) reason_count[r] = 0;
      disagreements = 0;
      watched_pct = 45;
      skipped_pct = 10;
      maint_pct = 17;
      inject_pct = 0;
      time_step_max = 3;
      sink_pct = 12;
    endfunction

    // -------------------------------------------------------------------------
    // Stimulus
    // -------------------------------------------------------------------------
    function stim_t empty_stim();
      stim_t s;
      s = '{kind: ST_EMPTY, op: MOP_READ, table_id: TBL_EM, default: '0};
      s.global_enable = 1'b1;
      s.ctrl_enable = 1'b1;
      return s;
    endfunction

    // Containers that the hash does not name get random values
    function hv_t dress(input hv_t flow);
      hv_t hv;
      bit  hashed[NUM_CONT];
      foreach (hashed[c]) hashed[c] = 1'b0;
      for (int i = 0; i < FW_HASH_CONT; i++) begin
        if (model.sel_valid[i] && model.sel_cont[i] < NUM_CONT) begin
          hashed[model.sel_cont[i]] = 1'b1;
        end
      end
      for (int c = 0; c < NUM_CONT; c++) begin
        hv[c] = hashed[c] ? flow[c] : 32'(rng.next());
      end
      return hv;
    endfunction

    function stim_t frame_stim(input hv_t flow, input int unsigned qid,
                               input logic [DEPTH_W-1:0] depth, input longint unsigned latency);
      stim_t s;
      s = empty_stim();
      s.kind = ST_FRAME;
      s.frame.hv = dress(flow);
      s.frame.qid = QID_W'(qid);
      s.frame.deq_depth = depth;
      s.latency = latency;
      s.collector = 2'(rng.below(4));
      return s;
    endfunction

    function stim_t maint_stim(input maint_op_e op, input table_e table_id,
                               input int unsigned index, input logic [2:0][31:0] data);
      stim_t s;
      s = empty_stim();
      s.kind = ST_MAINT;
      s.op = op;
      s.table_id = table_id;
      s.index = index;
      s.data = data;
      return s;
    endfunction

    // Fields the flow watch must ignore carry random values
    function hp_slot_t build_slot(input stim_t s);
      hp_slot_t                        slot;
      logic     [$bits(hp_slot_t)-1:0] raw;
      logic     [                63:0] chunk;
      chunk = '0;
      for (int i = 0; i < $bits(hp_slot_t); i++) begin
        if (i % 64 == 0) begin
          chunk = rng.next();
        end
        raw[i] = chunk[i%64];
      end
      slot = hp_slot_t'(raw);
      slot.kind = SLOT_EMPTY;
      if (s.kind == ST_FRAME) begin
        slot.kind = SLOT_FRAME;
        slot.body.hv[NUM_CONT-1:0] = s.frame.hv;
        slot.meta.sb.qid = s.frame.qid;
        slot.meta.sb.deq_depth = s.frame.deq_depth;
        slot.meta.sb.ig_ts = s.frame.ig_ts;
        slot.meta.rx = s.rx;
        slot.meta.prs.truncated = s.truncated;
        slot.meta.prs.parse_err = s.parse_err;
        slot.ctrl.fw_enable = s.ctrl_enable;
        slot.ctrl.collector = s.collector;
      end else if (s.kind == ST_MAINT) begin
        slot.kind = SLOT_MAINT;
        slot.body.maint.req.op = s.op;
        slot.body.maint.req.table_id = s.table_id;
        slot.body.maint.req.index = MAINT_IDX_W'(s.index);
        slot.body.maint.req.data[95:0] = s.data;
        slot.body.maint.req.done = 1'b0;
        slot.body.maint.req.ecc_single = 1'b0;
        slot.body.maint.req.ecc_double = 1'b0;
      end
      return slot;
    endfunction

    // -------------------------------------------------------------------------
    // C reference model
    // -------------------------------------------------------------------------
    function void c_write(input logic [31:0] addr, input logic [31:0] data);
      if (mi_dpi_reg_write(addr, data, 32'hF) != 0) begin
        $display("ERROR: the model refused a write of %h to %h", data, addr);
        errors++;
      end
    endfunction

    function logic [31:0] c_read(input logic [31:0] addr);
      int unsigned value;
      if (mi_dpi_reg_read(addr, value) != 0) begin
        $display("ERROR: the model refused a read of %h", addr);
        errors++;
      end
      return value;
    endfunction

    // Table command through the indirect registers, returning TBL_STATUS
    function logic [31:0] c_table(input maint_op_e op, input table_e table_id,
                                  input int unsigned index, input logic [2:0][31:0] data,
                                  output logic [2:0][31:0] rdata);
      logic [31:0] status;
      for (int w = 0; w < 3; w++) begin
        c_write(REG_TBL_WDATA + 32'(4 * w), data[w]);
      end
      c_write(REG_TBL_INDEX, index);
      c_write(REG_TBL_CMD, {24'h0, table_id, 2'b00, op});
      status = c_read(REG_TBL_STATUS);
      for (int w = 0; w < 3; w++) begin
        rdata[w] = c_read(REG_TBL_RDATA + 32'(4 * w));
      end
      if (status[STATUS_ERROR]) begin
        $display("ERROR: the model refused table %0d op %0d index %0d", table_id, op, index);
        errors++;
      end
      return status;
    endfunction

    // The error event of a slot is what it added to the model's log of the
    // flow records
    function ecc_t c_event(input logic [31:0] corrected, input logic [31:0] uncorrected);
      ecc_t result;
      result = '{default: '0};
      result.corrected = c_read(REG_ECC_FLOW) != corrected;
      result.uncorrected = c_read(REG_ECC_FLOW + 4) != uncorrected;
      result.valid = result.corrected || result.uncorrected;
      if (result.valid) begin
        result.addr = 16'(c_read(REG_ECC_FLOW + 8));
        result.syndrome = 10'(c_read(REG_ECC_FLOW + 12));
      end
      return result;
    endfunction

    function logic [7:0] c_frame(input stim_t s);
      int unsigned cont[64];
      foreach (cont[i]) begin
        cont[i] = (i < NUM_CONT) ? s.frame.hv[i] : 32'h0;
      end
      c_write(REG_CTRL, {31'h0, s.global_enable});
      return 8'(mi_dpi_fw_frame(
          cont,
          32'(s.frame.qid),
          32'(s.frame.deq_depth),
          64'(s.frame.ig_ts),
          64'(s.frame.now),
          int'(s.ctrl_enable)
      ));
    endfunction

    function expect_t c_predict(input stim_t s, output ecc_t event_ecc);
      expect_t              e;
      logic    [31:0]       corrected;
      logic    [31:0]       uncorrected;
      logic    [31:0]       status;
      logic    [ 2:0][31:0] rdata;

      e = '{op: MOP_READ, table_id: TBL_EM, default: '0};
      corrected = c_read(REG_ECC_FLOW);
      uncorrected = c_read(REG_ECC_FLOW + 4);
      if (s.kind == ST_FRAME) begin
        e.frame = 1'b1;
        e.collector = s.collector;
        if (s.rx == '0 && !s.truncated && !s.parse_err) begin
          e.reasons = c_frame(s);
          e.report  = (e.reasons != 0);
        end
      end else if (s.kind == ST_MAINT) begin
        e.maint = 1'b1;
        e.op = s.op;
        e.table_id = s.table_id;
        e.index = s.index;
        if (s.table_id == TBL_FW_REC && s.op != maint_op_e'(2'd3)) begin
          e.done = 1'b1;
          if (s.op == MOP_SCRUB) begin
            mi_dpi_fw_scrub(s.index, now);
          end else begin
            status = c_table(s.op, s.table_id, s.index, s.data, rdata);
          end
        end else if (s.table_id == TBL_FW_QUEUE && (s.op == MOP_READ || s.op == MOP_WRITE)) begin
          e.done = 1'b1;
          status = c_table(s.op, s.table_id, s.index, s.data, rdata);
        end
      end
      event_ecc = c_event(corrected, uncorrected);

      if (e.done && s.op == MOP_READ) begin
        e.data = MAINT_DATA_W'(rdata);
        e.single = status[STATUS_CORR];
        e.double_error = status[STATUS_UNCORR];
        e.check_data = 1'b1;
      end else if (e.done && s.op == MOP_SCRUB) begin
        e.single = event_ecc.corrected;
        e.double_error = event_ecc.uncorrected;
      end
      return e;
    endfunction

    // -------------------------------------------------------------------------
    // SystemVerilog reference per slot
    // -------------------------------------------------------------------------
    function expect_t sv_predict(input stim_t s, output ecc_t event_ecc);
      expect_t       e;
      frame_result_t result;
      read_result_t  read;
      hyst_t         entry;
      bit            single;
      bit            double_error;

      e = '{op: MOP_READ, table_id: TBL_EM, default: '0};
      event_ecc = '{default: '0};
      if (s.kind == ST_FRAME) begin
        e.frame = 1'b1;
        e.collector = s.collector;
        if (s.global_enable && s.ctrl_enable && s.rx == '0 && !s.truncated && !s.parse_err) begin
          result = model.frame(s.frame, event_ecc);
          e.report = result.report;
          e.reasons = result.reasons;
        end
      end else if (s.kind == ST_MAINT) begin
        e.maint = 1'b1;
        e.op = s.op;
        e.table_id = s.table_id;
        e.index = s.index;
        if (s.table_id == TBL_FW_REC && s.op != maint_op_e'(2'd3)) begin
          e.done = 1'b1;
          case (s.op)
            MOP_READ: begin
              read = model.read_record(s.index, event_ecc);
              e.check_data = 1'b1;
              e.data = MAINT_DATA_W'(read.data);
              e.single = read.single;
              e.double_error = read.double_error;
            end
            MOP_WRITE: begin
              model.write_record(s.index, {s.data[1], s.data[0]}, event_ecc);
            end
            default: begin
              model.scrub(s.index, now, event_ecc, single, double_error);
              e.single = single;
              e.double_error = double_error;
            end
          endcase
        end else if (s.table_id == TBL_FW_QUEUE && (s.op == MOP_READ || s.op == MOP_WRITE)) begin
          e.done = 1'b1;
          if (s.op == MOP_READ) begin
            entry = model.read_hyst(s.index);
            e.check_data = 1'b1;
            e.data = '0;
            e.data[31:0] = entry.high;
            e.data[63:32] = entry.low;
            e.data[64] = entry.high32;
            e.data[65] = entry.low32;
            e.data[66] = entry.depth_metric;
            e.data[67] = entry.enable;
            e.data[68] = entry.state;
          end else begin
            entry.high = s.data[0];
            entry.low = s.data[1];
            entry.high32 = s.data[2][0];
            entry.low32 = s.data[2][1];
            entry.depth_metric = s.data[2][2];
            entry.enable = s.data[2][3];
            entry.state = s.data[2][4];
            model.write_hyst(s.index, entry);
          end
        end
      end
      return e;
    endfunction

    function string describe(input expect_t e, input ecc_t event_ecc);
      return $sformatf(
          "reasons %b done %b data %h flags %b%b event %b%b %0d %h",
          e.reasons,
          e.done,
          e.data[95:0],
          e.single,
          e.double_error,
          event_ecc.corrected,
          event_ecc.uncorrected,
          event_ecc.addr,
          event_ecc.syndrome
      );
    endfunction

    function bit same_event(input ecc_t a, input ecc_t b);
      if (a.valid != b.valid || a.corrected != b.corrected || a.uncorrected != b.uncorrected) begin
        return 1'b0;
      end
      return !a.valid || (a.addr == b.addr && a.syndrome == b.syndrome);
    endfunction

    // -------------------------------------------------------------------------
    // Reference per slot
    // -------------------------------------------------------------------------
    // The C model gives the expectation. The SystemVerilog reference runs
    // beside it as a second check wherever the specification gives a value.
    function expect_t predict(input stim_t s, output ecc_t event_ecc);
      expect_t e;
      expect_t sv;
      ecc_t    sv_ecc;

      e = c_predict(s, event_ecc);
      sv = sv_predict(s, sv_ecc);
      e.tag = next_tag++;
      if (e.report != sv.report || e.reasons != sv.reasons || e.done != sv.done ||
          (e.done && e.op != MOP_WRITE &&
           (e.single != sv.single || e.double_error != sv.double_error)) ||
          (e.check_data && (!sv.check_data || e.data != sv.data)) ||
          !same_event(
              event_ecc, sv_ecc
          )) begin
        $display("ERROR: references disagree on slot %0d: C %s, SV %s", e.tag, describe(
                 e, event_ecc), describe(sv, sv_ecc));
        disagreements++;
        errors++;
      end
      // The sink export of mi_tmd joins the reasons of its frame (Datasheet,
      // section 9.1), to the collector of the control word
      if (s.kind == ST_FRAME && s.sink) begin
        e.sink = 1'b1;
        e.reasons[RSN_SINK] = 1'b1;
        e.report = 1'b1;
      end
      if (s.kind == ST_FRAME && e.frame && s.rx == '0 && !s.truncated && !s.parse_err &&
          s.global_enable && s.ctrl_enable) begin
        last_access[model.record_index(s.frame.hv)/PER_WORD] = slots;
      end
      if (e.done && s.table_id == TBL_FW_REC) begin
        last_access[s.index/PER_WORD] = slots;
      end
      for (int r = 0; r < 8; r++) begin
        reason_count[r] += int'(e.reasons[r]);
      end
      return e;
    endfunction

    // -------------------------------------------------------------------------
    // Queueing
    // -------------------------------------------------------------------------
    function item_t new_item();
      item_t item;
      item = '{kind: IT_CYCLE, default: '0};
      item.slot = '0;
      item.expected = '{op: MOP_READ, table_id: TBL_EM, default: '0};
      item.expected.tag = -1;
      item.ecc = '{default: '0};
      item.fw_enable = 1'b1;
      return item;
    endfunction

    // One slot after advance ns, returning what the model expects of it
    function expect_t q_slot(input stim_t s, input longint unsigned advance = 3);
      item_t item;
      now += advance;
      if (s.kind == ST_FRAME) begin
        s.frame.now   = now;
        s.frame.ig_ts = TS_W'(now - s.latency);
      end
      item = new_item();
      item.now = now;
      item.slot = build_slot(s);
      item.fw_enable = s.global_enable;
      item.expected = predict(s, item.ecc);
      items.push_back(item);
      slots++;
      return item.expected;
    endfunction

    function void q_idle(input int unsigned cycles);
      expect_t unused;
      repeat (cycles) unused = q_slot(empty_stim());
    endfunction

    function void q_drain();
      q_idle(LAT + 1);
    endfunction

    function void q_reg(input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                        input bit ack, input bit check_data, input logic [31:0] rdata);
      item_t item;
      item = new_item();
      now += 3;
      item.now = now;
      item.rb  = '{valid: 1'b1, write: write, addr: addr, wdata: wdata};
      items.push_back(item);
      if (write && ack) begin
        c_write(32'(addr), wdata);
      end
      slots++;
      item = new_item();
      now += 3;
      item.now = now;
      item.check_rsp = 1'b1;
      item.rsp_ack = ack;
      item.check_rsp_data = check_data;
      item.rsp_data = rdata;
      items.push_back(item);
      slots++;
    endfunction

    function void q_write(input logic [15:0] addr, input logic [31:0] data);
      q_reg(1'b1, addr, data, 1'b1, 1'b0, '0);
    endfunction

    function void q_expect(input logic [15:0] addr, input logic [31:0] data);
      q_reg(1'b0, addr, '0, 1'b1, 1'b1, data);
    endfunction

    function void q_none(input logic [15:0] addr);
      q_reg(1'b0, addr, '0, 1'b0, 1'b1, '0);
    endfunction

    // Reset of a few cycles and the sweep, with a register write and read in
    // the first cycles after reset when asked
    function void q_reset(input int unsigned reset_cycles, input bit access_registers);
      item_t item;
      item = new_item();
      item.kind = IT_RESET;
      item.reset_cycles = reset_cycles;
      item.check_rsp = access_registers;
      items.push_back(item);
      now += longint'(SWEEP_CYCLE_NS) * (longint'(reset_cycles) + longint'(SWEEP_WORDS) + 2);
      last_access.delete();
      model.reset();
      mi_dpi_reset();
      if (access_registers) begin
        model.lat_delta = 8'h5A;
        c_write(REG_LAT_DELTA, 32'h5A);
      end
      resets++;
    endfunction

    // -------------------------------------------------------------------------
    // Registers
    // -------------------------------------------------------------------------
    // Register writes happen with the header path empty, so no slot sees a
    // mix of old and new values
    function void configure(input config_t c);
      q_idle(LAT + 1);
      for (int i = 0; i < FW_HASH_CONT; i++) begin
        q_write(16'h0500 + 16'(4 * i), {c.sel_valid[i], 25'h0, 6'(c.sel_cont[i])});
      end
      q_write(16'h0530, 32'(c.lat_shift));
      q_write(16'h0534, 32'(c.depth_shift));
      q_write(16'h0538, 32'(c.lat_delta));
      q_write(16'h053C, 32'(c.depth_delta));
      q_write(16'h0540, 32'(c.refresh));
      q_write(16'h0544, 32'(c.time_shift));
      q_idle(1);
      for (int i = 0; i < FW_HASH_CONT; i++) begin
        model.sel_valid[i] = c.sel_valid[i];
        model.sel_cont[i]  = c.sel_cont[i] & 32'h3F;
      end
      model.lat_shift   = c.lat_shift & 32'h3F;
      model.depth_shift = c.depth_shift & 32'h1F;
      model.lat_delta   = 8'(c.lat_delta);
      model.depth_delta = 8'(c.depth_delta);
      model.refresh     = 30'(c.refresh);
      model.time_shift  = c.time_shift & 32'h1F;
    endfunction

    // Every register reads back its own fields, and its neighbours are not
    // answered
    function void register_map();
      logic [31:0] value[           6];
      bit          valid[FW_HASH_CONT];
      logic [ 5:0] cont [FW_HASH_CONT];
      for (int i = 0; i < FW_HASH_CONT; i++) begin
        valid[i] = rng.chance(50);
        cont[i]  = 6'(rng.below(64));
        q_write(16'h0500 + 16'(4 * i), {valid[i], 19'h7FFFF, 6'h3F, cont[i]});
      end
      foreach (value[r]) begin
        value[r] = 32'(rng.next());
        q_write(16'h0530 + 16'(4 * r), value[r]);
      end
      for (int i = 0; i < FW_HASH_CONT; i++) begin
        q_expect(16'h0500 + 16'(4 * i), {valid[i], 25'h0, cont[i]});
      end
      q_expect(16'h0530, value[0] & 32'h3F);
      q_expect(16'h0534, value[1] & 32'h1F);
      q_expect(16'h0538, value[2] & 32'hFF);
      q_expect(16'h053C, value[3] & 32'hFF);
      q_expect(16'h0540, value[4] & 32'h3FFF_FFFF);
      q_expect(16'h0544, value[5] & 32'h1F);
      q_none(16'h0548);
      q_none(16'h04FC);
      q_none(16'h0600);
      q_none(16'h052E);
    endfunction

    function void reset_values();
      for (int i = 0; i < FW_HASH_CONT; i++) begin
        q_expect(16'h0500 + 16'(4 * i), 32'h0);
      end
      for (int r = 0; r < 6; r++) begin
        q_expect(16'h0530 + 16'(4 * r), 32'h0);
      end
    endfunction

    // -------------------------------------------------------------------------
    // Flows
    // -------------------------------------------------------------------------
    function hv_t random_flow();
      hv_t flow;
      for (int c = 0; c < NUM_CONT; c++) begin
        flow[c] = 32'(rng.next());
      end
      return flow;
    endfunction

    // Random flows, pairs that share a record and pairs that share a word,
    // found among many random ones
    function void build_flows(input int unsigned count);
      hv_t         candidates [$];
      int          by_index   [int unsigned];
      int          by_word    [int unsigned];
      int unsigned same_index;
      int unsigned same_word;
      flows.delete();
      same_index = 0;
      same_word  = 0;
      for (int n = 0; n < SEARCH_FLOWS && flows.size() < count; n++) begin
        hv_t         flow;
        int unsigned index;
        flow  = random_flow();
        index = model.record_index(flow);
        if (by_index.exists(
                index
            ) && same_index < count / 3 && model.signature(
                flow
            ) != model.signature(
                candidates[by_index[index]]
            )) begin
          flows.push_back(candidates[by_index[index]]);
          flows.push_back(flow);
          same_index++;
        end else if (by_word.exists(
                index / PER_WORD
            ) && same_word < count / 3 && model.record_index(
                candidates[by_word[index/PER_WORD]]
            ) != index) begin
          flows.push_back(candidates[by_word[index/PER_WORD]]);
          flows.push_back(flow);
          same_word++;
        end
        by_index[index] = candidates.size();
        by_word[index/PER_WORD] = candidates.size();
        candidates.push_back(flow);
      end
      while (flows.size() < count) begin
        flows.push_back(random_flow());
      end
    endfunction

    function hv_t pick_flow();
      if (rng.chance(85)) begin
        return flows[rng.below(flows.size())];
      end
      return random_flow();
    endfunction

    function void find_pair(input bit same_record, output hv_t first, output hv_t second);
      int by_key[int unsigned];
      hv_t seen_flows[$];
      forever begin
        hv_t         flow;
        int unsigned index;
        int unsigned key;
        flow  = random_flow();
        index = model.record_index(flow);
        key   = same_record ? index : index / PER_WORD;
        if (by_key.exists(key)) begin
          first = seen_flows[by_key[key]];
          if (same_record ? (model.signature(
                  first
              ) != model.signature(
                  flow
              )) : (model.record_index(
                  first
              ) != index)) begin
            second = flow;
            return;
          end
        end
        by_key[key] = seen_flows.size();
        seen_flows.push_back(flow);
      end
    endfunction

    // -------------------------------------------------------------------------
    // Random traffic
    // -------------------------------------------------------------------------
    function longint unsigned pick_latency();
      case (rng.below(
          8
      ))
        0: return longint'(rng.below(4));
        1: return longint'(rng.below(1 << 12));
        2: return (64'd1 << 32) - 2 + longint'(rng.below(4));
        3: return (64'd1 << 48) - 1 - longint'(rng.below(1 << 20));
        4: return longint'(rng.next() & ((64'd1 << 48) - 1));
        default: return longint'(rng.below(1 << 16)) << rng.below(16);
      endcase
    endfunction

    function logic [DEPTH_W-1:0] pick_depth();
      case (rng.below(
          4
      ))
        0: return DEPTH_W'(rng.below(8));
        1: return DEPTH_W'(1 << 20);
        2: return DEPTH_W'(rng.below(1 << 12));
        default: return DEPTH_W'(rng.below(1 << 20));
      endcase
    endfunction

    // Record data that shares the signature of a known flow, so that frames
    // meet valid records with every combination of buckets and flags
    function logic [2:0][31:0] record_data(input hv_t flow);
      logic [63:0] value;
      value = rng.next();
      if (rng.chance(70)) begin
        value[63] = 1'b1;
        value[61:46] = model.signature(flow);
        value[29:0] = model.stamp_of(now) - 30'(rng.below(1 << 12));
      end
      return {32'(rng.next()), value[63:32], value[31:0]};
    endfunction

    function logic [2:0][31:0] hyst_data();
      logic [2:0][31:0] data;
      data[0] = 32'(rng.next());
      data[1] = 32'(rng.next());
      data[2] = 32'(rng.next());
      case (rng.below(
          4
      ))
        0: begin
          data[0] = 32'(rng.below(1 << 14));
          data[1] = data[0] >> 1;
          data[2][1:0] = 2'b00;
        end
        1: begin
          data[0] = '0;
          data[1] = 32'hFFFF_FFFF;
          data[2][1:0] = 2'b01;
        end
        2: begin
          data[0] = 32'(rng.below(1 << 20));
          data[1] = data[0] - 32'(rng.below(64));
          data[2][1:0] = 2'b00;
          data[2][2] = 1'b1;
        end
        default: begin
          data[2][1:0] = 2'(rng.below(4));
        end
      endcase
      data[2][3] = rng.chance(85);
      return data;
    endfunction

    function stim_t random_stim();
      stim_t       s;
      int unsigned roll;
      hv_t         flow;
      roll = rng.below(100);
      flow = pick_flow();
      if (roll < watched_pct + skipped_pct) begin
        s = frame_stim(flow, hot_queues[rng.below(HOT_QUEUES)], pick_depth(), pick_latency());
        if (rng.chance(10)) begin
          s.frame.qid = QID_W'(rng.below(NUM_QUEUES));
        end
        if (roll >= watched_pct) begin
          case (rng.below(
              6
          ))
            0: s.rx = rx_flags_t'(4'(1 << rng.below(4)));
            1: s.truncated = 1'b1;
            2: s.parse_err = 1'b1;
            3: s.ctrl_enable = 1'b0;
            4: s.global_enable = 1'b0;
            default: s.rx = rx_flags_t'(4'(rng.below(16)) | 4'd1);
          endcase
        end
        s.sink = s.rx == '0 && !s.truncated && !s.parse_err && rng.chance(sink_pct);
      end else if (roll < watched_pct + skipped_pct + maint_pct) begin
        case (rng.below(
            9
        ))
          0, 1: s = maint_stim(MOP_READ, TBL_FW_REC, model.record_index(flow), '0);
          2, 3: s = maint_stim(MOP_WRITE, TBL_FW_REC, model.record_index(flow), record_data(flow));
          4:
          s = maint_stim(MOP_SCRUB, TBL_FW_REC, model.record_index(flow) & ~32'(PER_WORD - 1), '0);
          5: s = maint_stim(MOP_READ, TBL_FW_QUEUE, hot_queues[rng.below(HOT_QUEUES)], '0);
          6:
          s = maint_stim(MOP_WRITE, TBL_FW_QUEUE, hot_queues[rng.below(HOT_QUEUES)], hyst_data());
          7:
          s = maint_stim(
              maint_op_e'(rng.below(
                  3
              )),
              table_e'(rng.below(
                  5
              )),
              rng.below(
                  1 << 14
              ),
              {
                32'(rng.next()), 32'(rng.next()), 32'(rng.next())
              }
          );
          default: s = maint_stim(MOP_WRITE, TBL_FW_REC, model.record_index(flow), '0);
        endcase
      end else begin
        s = empty_stim();
        s.global_enable = rng.chance(95);
      end
      return s;
    endfunction

    // Rare jumps near half the stamp wrap age records between two scrubs
    function longint unsigned random_advance();
      case (rng.below(
          200
      ))
        0: return longint'(rng.below(1 << 16)) << rng.below(16);
        1: return 64'd1 << (28 + rng.below(4));
        2: return (64'd1 << (29 + model.time_shift)) - longint'(rng.below(1 << 8));
        default: return 64'(2 + rng.below(time_step_max));
      endcase
    endfunction

    // A short run of slots on the two flows of one pair, back to back or one
    // cycle apart: frames, scrubs, reads and writes of their word
    function void burst();
      expect_t     unused;
      int unsigned pair;
      hv_t         flow;
      pair = 2 * rng.below(flows.size() / 2);
      if (rng.chance(30)) begin
        now += (64'd1 << (29 + model.time_shift)) + longint'(rng.below(1 << 10));
      end
      repeat (2 + rng.below(
          5
      )) begin
        flow = flows[pair+rng.below(2)];
        case (rng.below(
            6
        ))
          0, 1, 2: begin
            unused = q_slot(
                frame_stim(flow, hot_queues[rng.below(HOT_QUEUES)], pick_depth(), pick_latency()));
          end
          3: unused = q_slot(maint_stim(MOP_SCRUB, TBL_FW_REC, word_of(flow), '0));
          4:
          unused = q_slot(
              maint_stim(MOP_WRITE, TBL_FW_REC, model.record_index(flow), record_data(flow)));
          default: unused = q_slot(maint_stim(MOP_READ, TBL_FW_REC, model.record_index(flow), '0));
        endcase
        if (rng.chance(25)) begin
          q_idle(1);
        end
      end
    endfunction

    // One or two flips in records of a word that no access has in flight, so
    // the flips fall between two slots of the serial order
    function void maybe_inject();
      int unsigned index;
      int unsigned word;
      item_t       item;
      if (!rng.chance(inject_pct)) begin
        return;
      end
      index = model.record_index(pick_flow());
      word  = index / PER_WORD;
      if (last_access.exists(word) && slots < last_access[word] + IDLE_FLIGHT) begin
        return;
      end
      for (int k = 0; k < PER_WORD; k++) begin
        int unsigned count;
        logic [9:0] syndrome;
        if (model.flips[word*PER_WORD+k] != '0 || !rng.chance(40)) begin
          continue;
        end
        item = new_item();
        item.kind = IT_INJECT;
        item.word = word;
        item.record = k;
        count = rng.chance(60) ? 1 : 2;
        for (int f = 0; f < count; f++) begin
          int unsigned b;
          do begin
            b = rng.below(REC_CODE_W);
          end while (item.flips[b]);
          item.flips[b] = 1'b1;
        end
        model.flips[word*PER_WORD+k] = item.flips;
        syndrome =
            10'(mi_secded_ref_pkg::flip_syndrome(REC_W, mi_secded_ref_pkg::word_t'(item.flips)));
        mi_dpi_ecc_inject(RAM_FLOW, word * PER_WORD + k, int'(count), 32'(syndrome),
                          item.flips[31:0], item.flips[63:32]);
        items.push_back(item);
        injections++;
      end
    endfunction

    function config_t random_config();
      config_t     c;
      int unsigned count;
      count = rng.below(4);
      for (int i = 0; i < FW_HASH_CONT; i++) begin
        c.sel_cont[i] = rng.chance(80) ? rng.below(NUM_CONT) : rng.below(64);
        case (count)
          0: c.sel_valid[i] = rng.chance(30);
          1: c.sel_valid[i] = 1'b1;
          2: c.sel_valid[i] = (i == FW_HASH_CONT - 1);
          default: c.sel_valid[i] = rng.chance(60);
        endcase
      end
      c.lat_shift = rng.chance(10) ? 32 + rng.below(32) : rng.below(20);
      c.depth_shift = rng.below(14);
      c.lat_delta = rng.chance(15) ? 0 : 1 + rng.below(4);
      c.depth_delta = rng.chance(15) ? 0 : 1 + rng.below(4);
      c.refresh = rng.chance(35) ? 0 : 1 + rng.below(1 << 14);
      c.time_shift = rng.below(6);
      return c;
    endfunction

    function void random_phase(input int unsigned cycles);
      expect_t unused;
      configure(random_config());
      build_flows(HOT_FLOWS);
      for (int q = 0; q < HOT_QUEUES; q++) begin
        hot_queues[q] = rng.below(NUM_QUEUES);
      end
      for (int q = 0; q < HOT_QUEUES; q++) begin
        unused = q_slot(maint_stim(MOP_WRITE, TBL_FW_QUEUE, hot_queues[q], hyst_data()));
      end
      for (int n = 0; n < cycles; n++) begin
        maybe_inject();
        if (rng.chance(4)) begin
          burst();
        end else begin
          unused = q_slot(random_stim(), random_advance());
        end
      end
    endfunction

    // -------------------------------------------------------------------------
    // Directed cases
    // -------------------------------------------------------------------------
    // The model's result is compared here with the value the specification
    // gives for the case, and the DUT is compared with the model when the
    // program runs.
    function void expect_reasons(input expect_t e, input logic [7:0] want, input string what);
      directed_checks++;
      if (e.reasons !== want) begin
        $display("ERROR: %s: model gives reasons %b, expected %b", what, e.reasons, want);
        errors++;
      end
    endfunction

    function expect_t send(input hv_t flow, input int unsigned qid, input logic [DEPTH_W-1:0] depth,
                           input longint unsigned latency, input longint unsigned advance = 3);
      return q_slot(frame_stim(flow, qid, depth, latency), advance);
    endfunction

    // A frame of mi_tmd's outcome sink, with or without the flow watch
    // enable of its control word
    function expect_t send_sink(input hv_t flow, input int unsigned qid,
                                input logic [DEPTH_W-1:0] depth, input longint unsigned latency,
                                input bit sink, input bit ctrl_enable);
      stim_t s;
      s = frame_stim(flow, qid, depth, latency);
      s.sink = sink;
      s.ctrl_enable = ctrl_enable;
      return q_slot(s);
    endfunction

    function expect_t table_slot(input maint_op_e op, input table_e table_id,
                                 input int unsigned index, input logic [2:0][31:0] data);
      return q_slot(maint_stim(op, table_id, index, data));
    endfunction

    function int unsigned word_of(input hv_t flow);
      return model.record_index(flow) & ~32'(PER_WORD - 1);
    endfunction

    function void directed();
      config_t        c;
      hv_t            a;
      hv_t            b;
      hv_t            d;
      hv_t            e;
      hv_t            g;
      expect_t        t      [8];
      expect_t        unused;
      logic    [31:0] hi;

      foreach (c.sel_valid[i]) begin
        c.sel_valid[i] = 1'b0;
        c.sel_cont[i]  = 0;
      end
      c.sel_valid[0] = 1'b1;
      c.sel_cont[0] = 3;
      c.sel_valid[2] = 1'b1;
      c.sel_cont[2] = 10;
      c.sel_valid[7] = 1'b1;
      c.sel_cont[7] = 3;
      c.sel_valid[11] = 1'b1;
      c.sel_cont[11] = 1;
      c.lat_shift = 4;
      c.depth_shift = 2;
      c.lat_delta = 3;
      c.depth_delta = 0;
      c.refresh = 0;
      c.time_shift = 0;
      configure(c);

      // New flow, then the same buckets back to back
      a = random_flow();
      expect_reasons(send(a, 1, 40, 160), bits_of(R_NEW), "new flow");
      expect_reasons(send(a, 1, 40, 160), 8'h0, "same buckets back to back");
      expect_reasons(send(a, 1, 40, 175), 8'h0, "latency within its bucket");

      // Latency bucket delta of 3 at shift 4, from stored bucket 10
      expect_reasons(send(a, 1, 40, 12 * 16), 8'h0, "latency bucket two apart");
      expect_reasons(send(a, 1, 40, 13 * 16), bits_of(R_LAT), "latency bucket three apart");
      expect_reasons(send(a, 1, 40, 13 * 16), 8'h0, "latency bucket after its report");
      expect_reasons(send(a, 1, 40, 10 * 16 + 15), bits_of(R_LAT), "latency bucket three down");
      expect_reasons(send(a, 1, 40, 64'd1 << 40), bits_of(R_LAT), "latency bucket saturated");
      expect_reasons(send(a, 1, 40, 252 * 16), bits_of(R_LAT), "three below saturation");
      c.lat_shift = 32;
      configure(c);
      expect_reasons(send(a, 1, 40, 64'd1 << 40), bits_of(R_LAT), "latency shift of 32");
      expect_reasons(send(a, 1, 40, (64'd1 << 32) - 1), 8'h0, "latency shift of 32 again");
      c.lat_shift   = 4;

      // Depth delta of 2 at shift 2, with the latency delta off
      c.lat_delta   = 0;
      c.depth_delta = 2;
      configure(c);
      expect_reasons(send(a, 1, 40, 0), 8'h0, "latency delta off");
      expect_reasons(send(a, 1, 40 + 4, 0), 8'h0, "depth bucket one apart");
      expect_reasons(send(a, 1, 40 + 8, 0), bits_of(R_DEPTH), "depth bucket two apart");
      expect_reasons(send(a, 1, 21'h100000, 0), bits_of(R_DEPTH), "depth of 2^20 saturates");
      expect_reasons(send(a, 1, 255 * 4 + 3, 0), 8'h0, "depth bucket 255 unsaturated");
      expect_reasons(send(a, 1, 253 * 4 + 3, 0), bits_of(R_DEPTH), "two below saturation");

      // Refresh after 100 units of 4 ns, from a record written by software
      c.depth_delta = 0;
      c.refresh = 100;
      c.time_shift = 2;
      configure(c);
      unused = table_slot(MOP_WRITE, TBL_FW_REC, model.record_index(a), '0);
      expect_reasons(send(a, 1, 0, 0, 4), bits_of(R_NEW), "record cleared by software");
      expect_reasons(send(a, 1, 0, 0, 99 * 4), 8'h0, "refresh one unit early");
      expect_reasons(send(a, 1, 0, 0, 4), bits_of(R_REFRESH), "refresh at its timeout");
      expect_reasons(send(a, 1, 0, 0, 100 * 4), bits_of(R_REFRESH), "refresh back to back");

      // Eviction on a shared record, back to back and spaced
      c.refresh = 0;
      c.time_shift = 0;
      configure(c);
      find_pair(1'b1, b, d);
      expect_reasons(send(b, 2, 0, 0), bits_of(R_NEW), "first of two flows on one record");
      expect_reasons(send(d, 2, 0, 0), bits_of(R_EVICT), "second flow evicts");
      expect_reasons(send(b, 2, 0, 0), bits_of(R_EVICT), "first flow evicts back");
      expect_reasons(send(b, 2, 0, 0), 8'h0, "owner again");
      q_idle(2);
      expect_reasons(send(d, 2, 0, 0), bits_of(R_EVICT), "eviction two cycles later");
      q_idle(4);
      expect_reasons(send(d, 2, 0, 0), 8'h0, "owner after a gap");

      // Two records of one word at every spacing
      find_pair(1'b0, e, g);
      for (int gap = 0; gap < LAT + 2; gap++) begin
        expect_reasons(send(e, 2, 0, 0), (gap == 0) ? bits_of(R_NEW) : 8'h0, "first of a word");
        q_idle(gap);
        expect_reasons(send(g, 2, 0, 0), (gap == 0) ? bits_of(R_NEW) : 8'h0, "second of a word");
        q_idle(gap);
        expect_reasons(send(e, 2, 0, 0), 8'h0, "first record again");
        expect_reasons(send(g, 2, 0, 0), 8'h0, "second record again");
        q_drain();
      end

      // Hysteresis on latency with thresholds of 1 ns and 0 ns
      unused = table_slot(MOP_WRITE, TBL_FW_QUEUE, 5, {32'b01000, 32'd0, 32'd1});
      expect_reasons(send(e, 5, 0, 0), 8'h0, "latency 0 below 1 ns");
      expect_reasons(send(e, 5, 0, 1), bits_of(R_UP), "latency 1 ns reaches 1 ns");
      expect_reasons(send(e, 5, 0, 1), 8'h0, "high state stays");
      expect_reasons(send(e, 5, 0, 0), bits_of(R_DOWN), "latency 0 at the low threshold");

      // Thresholds of 2^32 ns and 2^32 - 1 ns
      unused = table_slot(MOP_WRITE, TBL_FW_QUEUE, 6, {32'b01001, 32'hFFFF_FFFF, 32'd0});
      expect_reasons(send(e, 6, 0, (64'd1 << 32) - 1), 8'h0, "2^32 - 1 ns below 2^32 ns");
      expect_reasons(send(e, 6, 0, 64'd1 << 32), bits_of(R_UP), "2^32 ns reaches 2^32 ns");
      expect_reasons(send(e, 6, 0, 64'd1 << 40), 8'h0, "saturated latency in the high state");
      expect_reasons(send(e, 6, 0, (64'd1 << 32) - 1), bits_of(R_DOWN), "2^32 - 1 ns at the low");
      expect_reasons(send(e, 6, 0, (64'd1 << 48) - 1), bits_of(R_UP),
                     "ingress after egress saturates across the 2^48 wrap");

      // Depth metric, read and written between frames
      unused = table_slot(MOP_WRITE, TBL_FW_QUEUE, 7, {32'b01100, 32'd1000, 32'd2000});
      expect_reasons(send(e, 7, 2000, 64'd1 << 40), bits_of(R_UP), "depth reaches its high");
      unused = table_slot(MOP_READ, TBL_FW_QUEUE, 7, '0);
      expect_reasons(send(e, 7, 1001, 0), 8'h0, "depth above the low threshold");
      expect_reasons(send(e, 7, 1000, 0), bits_of(R_DOWN), "depth at the low threshold");
      unused = table_slot(MOP_WRITE, TBL_FW_QUEUE, 7, {32'b00100, 32'd1000, 32'd2000});
      expect_reasons(send(e, 7, 5000, 0), 8'h0, "disabled entry");
      unused = table_slot(MOP_READ, TBL_FW_QUEUE, 7, '0);

      // Table writes of a record right before and right after its frames
      hi = {1'b1, 1'b1, model.signature(a), 8'd0, 6'd0};
      unused = table_slot(MOP_WRITE, TBL_FW_REC, model.record_index(a), {32'h0, hi, 32'h0});
      expect_reasons(send(a, 1, 0, 0), bits_of(R_REFRESH), "refresh_due written by software");
      expect_reasons(send(a, 1, 0, 0), 8'h0, "refresh_due cleared by the report");
      unused = table_slot(MOP_READ, TBL_FW_REC, model.record_index(a), '0);
      unused = table_slot(MOP_WRITE, TBL_FW_REC, model.record_index(a), '0);
      expect_reasons(send(a, 1, 0, 0), bits_of(R_NEW), "record cleared right before");
      unused = table_slot(
          MOP_WRITE,
          TBL_FW_REC,
          model.record_index(
              a
          ),
          {
            32'h0, {2'b10, ~model.signature(a), 14'h0}, 32'h0
          }
      );
      expect_reasons(send(a, 1, 0, 0), bits_of(R_EVICT), "signature written by software");
      unused = table_slot(MOP_READ, TBL_FW_REC, model.record_index(a), '0);

      // Idle across the 2^30 stamp wrap: only aged records refresh
      c.refresh = 1000;
      configure(c);
      unused = send(e, 0, 0, 0);
      unused = send(g, 0, 0, 0);
      q_drain();
      unused = table_slot(MOP_SCRUB, TBL_FW_REC, word_of(e), '0);
      unused = q_slot(maint_stim(MOP_SCRUB, TBL_FW_REC, word_of(e), '0), (64'd1 << 29) + 5);
      q_drain();
      now += 64'd1 << 29;
      expect_reasons(send(e, 0, 0, 0), bits_of(R_REFRESH), "aged record after the wrap");
      expect_reasons(send(g, 0, 0, 0), bits_of(R_REFRESH), "aged neighbour after the wrap");
      q_drain();

      // The same without a scrub: the wrap hides the idle time
      unused = send(e, 0, 0, 0);
      q_drain();
      now += (64'd1 << 30) + 10;
      expect_reasons(send(e, 0, 0, 0), 8'h0, "no scrub, the wrap hides the idle time");
      unused = table_slot(MOP_SCRUB, TBL_FW_REC, word_of(e), '0);
      expect_reasons(send(e, 0, 0, 0), 8'h0, "young record is not aged");

      // Scrubs right before and between frames of one word
      now += 64'd1 << 29;
      unused = table_slot(MOP_SCRUB, TBL_FW_REC, word_of(e), '0);
      expect_reasons(send(e, 0, 0, 0), bits_of(R_REFRESH), "frame right behind the scrub");
      unused = table_slot(MOP_SCRUB, TBL_FW_REC, word_of(e), '0);
      expect_reasons(send(g, 0, 0, 0), bits_of(R_REFRESH), "neighbour after two scrubs");
      expect_reasons(send(e, 0, 0, 0), 8'h0, "young again");
      unused = table_slot(MOP_READ, TBL_FW_REC, model.record_index(g), '0);

      // With the timeout off only refresh_due reports the idle flow
      c.refresh = 0;
      configure(c);
      now += 64'd1 << 29;
      unused = table_slot(MOP_SCRUB, TBL_FW_REC, word_of(e), '0);
      expect_reasons(send(e, 0, 0, 0), bits_of(R_REFRESH), "refresh_due right behind the scrub");
      expect_reasons(send(g, 0, 0, 0), bits_of(R_REFRESH), "refresh_due two behind the scrub");
      expect_reasons(send(e, 0, 0, 0), 8'h0, "refresh_due cleared");
      now += 64'd1 << 29;
      expect_reasons(send(g, 0, 0, 0), 8'h0, "aged but not scrubbed");
      unused = table_slot(MOP_SCRUB, TBL_FW_REC, word_of(e), '0);
      q_idle(1);
      expect_reasons(send(g, 0, 0, 0), bits_of(R_REFRESH), "refresh_due one cycle after");
      expect_reasons(send(e, 0, 0, 0), bits_of(R_REFRESH), "refresh_due three after");

      // Sink exports alone and with flow watch reasons, on frames the flow
      // watch does not track, and back to back with other frames
      q_drain();
      expect_reasons(send_sink(e, 3, 0, 0, 1'b1, 1'b1), bits_of(RSN_SINK), "sink export alone");
      expect_reasons(send_sink(e, 3, 0, 0, 1'b0, 1'b1), 8'h0, "frame after a sink export");
      expect_reasons(send_sink(e, 3, 0, 0, 1'b1, 1'b0), bits_of(RSN_SINK), "sink, untracked frame");
      d = random_flow();
      unused = table_slot(MOP_WRITE, TBL_FW_REC, model.record_index(d), '0);
      expect_reasons(send_sink(d, 3, 0, 0, 1'b1, 1'b1), bits_of(R_NEW, RSN_SINK),
                     "sink export of a new flow");
      expect_reasons(send_sink(d, 3, 0, 0, 1'b1, 1'b1), bits_of(RSN_SINK), "sink back to back");
      unused = table_slot(MOP_READ, TBL_FW_REC, model.record_index(d), '0);
      expect_reasons(send_sink(d, 3, 0, 0, 1'b1, 1'b1), bits_of(RSN_SINK), "sink behind a read");
      for (int gap = 0; gap < LAT + 2; gap++) begin
        expect_reasons(send_sink(d, 4, 0, 0, 1'b1, 1'b1), bits_of(RSN_SINK), "sink at a gap");
        q_idle(gap);
        expect_reasons(send_sink(d, 4, 0, 0, 1'b0, 1'b1), 8'h0, "transit frame at a gap");
        q_idle(gap);
      end
      q_drain();

      // Unknown operations on the flow watch tables are not done
      unused = table_slot(maint_op_e'(2'd3), TBL_FW_REC, 0, '0);
      unused = table_slot(MOP_SCRUB, TBL_FW_QUEUE, 0, '0);
      q_drain();
    endfunction
  endclass

endpackage
