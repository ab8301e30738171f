// =============================================================================
// mi_csr_ref_pkg.sv : reference model of the configuration unit
// =============================================================================

package mi_csr_ref_pkg;

  import mi_pkg::*;

  // ===========================================================================
  // Register map
  // ===========================================================================
  localparam int unsigned R_ID = 'h0000;
  localparam int unsigned R_VERSION = 'h0004;
  localparam int unsigned R_CTRL = 'h0008;
  localparam int unsigned R_STATUS = 'h000C;
  localparam int unsigned R_IRQ_STATUS = 'h0010;
  localparam int unsigned R_IRQ_ENABLE = 'h0014;
  localparam int unsigned R_SCRUB_INTERVAL = 'h0018;
  localparam int unsigned R_COUNTER_CLEAR = 'h001C;
  localparam int unsigned R_BANK_SWITCH = 'h0020;
  localparam int unsigned R_ECC_UNCORR = 'h0024;
  localparam int unsigned R_TBL_CMD = 'h0300;
  localparam int unsigned R_TBL_INDEX = 'h0304;
  localparam int unsigned R_TBL_STATUS = 'h0308;
  localparam int unsigned R_TBL_WDATA = 'h0340;
  localparam int unsigned R_TBL_RDATA = 'h03A0;
  localparam int unsigned R_COUNTERS = 'h0800;
  localparam int unsigned R_STAGE_COUNTERS = 'h0880;
  localparam int unsigned R_ECC_LOG = 'h0A00;

  // Registers of the register-bus stand-in (mi_rx limits, one stage and one
  // parse bank word, plus a word that refuses reads)
  localparam int unsigned U_RUNT = 'h0100;
  localparam int unsigned U_GIANT = 'h0104;
  localparam int unsigned U_STAGE_CTRL = 'h1000;
  localparam int unsigned U_PG_KEY = 'h2000;
  localparam int unsigned U_NO_READ = 'h2004;

  localparam int unsigned ID_VALUE = 'h4D49_4E54;
  localparam int unsigned VERSION_VALUE = 'h0001_0000;
  localparam int unsigned SCRUB_RESET = 'h1000;
  localparam int SWEEP_CYCLES = 16384;
  localparam int TBL_WORDS = 17;
  localparam int FRAME_COUNTERS = 20;
  localparam int IRQ_BITS = 6;

  // Error log numbers seen at the registers. Stage s owns RAMs 5s to 5s + 4
  // and the flow records are RAM 30 in every build. At the i_ecc port the
  // flow records are the last entry.
  localparam int LOG_RAMS = 31;
  localparam int LOG_RAM_FLOW = 30;
  localparam int LOG_STAGE_RAMS = 5 * NUM_STAGES;
  localparam int PORT_FLOW = NUM_RAMS - 1;

  function automatic int log_number(input int port);
    return (port == PORT_FLOW) ? LOG_RAM_FLOW : port;
  endfunction

  function automatic bit log_present(input int number);
    return number < LOG_STAGE_RAMS || number == LOG_RAM_FLOW;
  endfunction

  // ===========================================================================
  // Unit timing seen at the ports
  // ===========================================================================
  // An event pulse in cycle c reaches IRQ_STATUS, ECC_UNCORR, the counters
  // and the error log at the edge that ends cycle c + 1. A write on the
  // register bus in cycle t is answered from the state of cycle t and takes
  // effect at the edge that ends cycle t + 1, its response cycle
  // (Microarchitecture, section 5.1). COUNTER_CLEAR wins over the events
  // counted at that edge. o_irq follows the status and enable
  // registers one cycle later. A maintenance slot returned in cycle r ends
  // the command or switch at the edge that ends cycle r.

  typedef struct {
    bit          ack;
    bit          err;
    logic [31:0] rdata;
  } ref_rsp_t;

  // Counter numbers of the frame events, in register order
  function automatic logic [FRAME_COUNTERS-1:0] event_bits(input frame_events_t ev);
    logic [FRAME_COUNTERS-1:0] bits;
    bits = {
      ev.sink_err,
      ev.sink_strip,
      ev.rpt_drop_off,
      ev.rpt_drop_full,
      ev.rpt_drop_token,
      ev.rpt_sent,
      ev.tx_frame,
      ev.tel_mismatch,
      ev.mtu_exceeded,
      ev.hop_exceeded,
      ev.inserted,
      ev.parse_err,
      ev.truncated,
      ev.rx_discard,
      ev.rx_sof_abort,
      ev.rx_bad_keep,
      ev.rx_giant,
      ev.rx_runt,
      ev.rx_sb_err,
      ev.rx_frame
    };
    return bits;
  endfunction

  // Table entry ranges of the indirect access table
  function automatic bit command_valid(input int op, input int table_code, input int stage,
                                       input int unsigned index);
    bit staged;
    int unsigned way;
    int unsigned row;
    if (op != 0 && op != 1) return 0;
    staged = (table_code <= 4);
    if (staged && stage >= NUM_STAGES) return 0;
    case (table_code)
      0: begin
        way = index % 8;
        row = (index / 128) % 512;
        if (((index / 8) % 16) != 0) return 0;
        return way < EM_WAYS && row < EM_ROWS;
      end
      1, 2: return index < TCM_ENTRIES;
      3: return index < ACT_PROGS;
      4: return index < SAL_WORDS;
      5: return index < FW_RECORDS;
      6: return index < NUM_QUEUES;
      default: return 0;
    endcase
  endfunction

  // ===========================================================================
  // Model
  // ===========================================================================
  class mi_csr_ref;

    // Visible state of the current cycle
    int unsigned                cycles_since_reset;
    bit          [         2:0] ctrl;
    bit          [IRQ_BITS-1:0] irq_status;
    bit          [IRQ_BITS-1:0] irq_enable;
    bit          [        15:0] scrub_interval;
    bit          [LOG_RAMS-1:0] ecc_uncorr;
    bit                         switch_pending;
    bit                         irq;
    int unsigned                counter            [FRAME_COUNTERS + 4 * NUM_STAGES];
    int unsigned                ecc_corr_count     [                       LOG_RAMS];
    int unsigned                ecc_uncorr_count   [                       LOG_RAMS];
    bit          [        15:0] ecc_addr           [                       LOG_RAMS];
    bit          [         9:0] ecc_syndrome       [                       LOG_RAMS];
    bit                         ecc_last_uncorr    [                       LOG_RAMS];

    bit          [        16:0] tbl_index;
    logic        [        31:0] tbl_wdata          [                      TBL_WORDS];
    logic        [        31:0] tbl_rdata          [                      TBL_WORDS];
    bit                         tbl_busy;
    bit                         tbl_done;
    bit                         tbl_ecc_single;
    bit                         tbl_ecc_double;
    bit                         tbl_error;
    int                         cmd_op;

    // Write taken in the previous cycle, which lands at the edge ending this one
    bit                         held_valid;
    int unsigned                held_addr;
    logic        [        31:0] held_data;

    bit          [        13:0] unit_runt;
    bit          [        13:0] unit_giant;
    bit                         unit_stage_enable;
    bit          [        31:0] unit_pg_key;

    // Maintenance requests in request order (commands and switches)
    maint_t                     requests           [                              $];

    // Activity seen, for the end-of-test summary
    int unsigned                commands_started;
    int unsigned                commands_bad;
    int unsigned                switches_started;
    int unsigned                switches_refused;
    int unsigned                busy_refusals;
    int unsigned                clears;

    function new();
      reset();
    endfunction

    function void reset();
      cycles_since_reset = 0;
      ctrl               = '0;
      irq_status         = '0;
      irq_enable         = '0;
      scrub_interval     = 16'(SCRUB_RESET);
      ecc_uncorr         = '0;
      switch_pending     = 0;
      irq                = 0;
      held_valid         = 0;
      held_addr          = 0;
      held_data          = '0;
      foreach (counter[i]) counter[i] = 0;
      for (int r = 0; r < LOG_RAMS; r++) begin
        ecc_corr_count[r]   = 0;
        ecc_uncorr_count[r] = 0;
        ecc_addr[r]         = '0;
        ecc_syndrome[r]     = '0;
        ecc_last_uncorr[r]  = 0;
      end
      tbl_index = '0;
      for (int i = 0; i < TBL_WORDS; i++) begin
        tbl_wdata[i] = '0;
        tbl_rdata[i] = '0;
      end
      tbl_busy          = 0;
      tbl_done          = 0;
      tbl_ecc_single    = 0;
      tbl_ecc_double    = 0;
      tbl_error         = 0;
      cmd_op            = 0;
      unit_runt         = 14'(RUNT_RESET);
      unit_giant        = 14'(GIANT_RESET);
      unit_stage_enable = 0;
      unit_pg_key       = '0;
      requests.delete();
    endfunction

    function bit sweep_busy();
      return cycles_since_reset < SWEEP_CYCLES;
    endfunction

    // -------------------------------------------------------------------------
    // Reads
    // -------------------------------------------------------------------------
    function ref_rsp_t read_word(input int unsigned addr, input bit active_bank);
      ref_rsp_t    rsp;
      int unsigned offset;
      int          ram;
      rsp = '{ack: 1, err: 0, rdata: '0};
      case (addr)
        R_ID: rsp.rdata = ID_VALUE;
        R_VERSION: rsp.rdata = VERSION_VALUE;
        R_CTRL: rsp.rdata = 32'(ctrl);
        R_STATUS: rsp.rdata = {28'd0, tbl_busy, switch_pending, active_bank, sweep_busy()};
        R_IRQ_STATUS: rsp.rdata = 32'(irq_status);
        R_IRQ_ENABLE: rsp.rdata = 32'(irq_enable);
        R_SCRUB_INTERVAL: rsp.rdata = 32'(scrub_interval);
        R_COUNTER_CLEAR: rsp.rdata = '0;
        R_BANK_SWITCH: rsp.rdata = '0;
        R_ECC_UNCORR: rsp.rdata = 32'(ecc_uncorr);
        R_TBL_CMD: rsp.rdata = '0;
        R_TBL_INDEX: rsp.rdata = 32'(tbl_index);
        R_TBL_STATUS:
        rsp.rdata = {27'd0, tbl_error, tbl_ecc_double, tbl_ecc_single, tbl_done, tbl_busy};
        U_RUNT: rsp.rdata = 32'(unit_runt);
        U_GIANT: rsp.rdata = 32'(unit_giant);
        U_STAGE_CTRL: rsp.rdata = 32'(unit_stage_enable);
        U_PG_KEY: rsp.rdata = unit_pg_key;
        U_NO_READ: rsp.err = 1;
        default: begin
          rsp.ack = 0;
          if (addr >= R_TBL_WDATA && addr < R_TBL_WDATA + 4 * TBL_WORDS) begin
            rsp = '{ack: 1, err: 0, rdata: tbl_wdata[(addr-R_TBL_WDATA)/4]};
          end else if (addr >= R_TBL_RDATA && addr < R_TBL_RDATA + 4 * TBL_WORDS) begin
            rsp = '{ack: 1, err: 0, rdata: tbl_rdata[(addr-R_TBL_RDATA)/4]};
          end else if (addr >= R_COUNTERS && addr < R_COUNTERS + 4 * FRAME_COUNTERS) begin
            rsp = '{ack: 1, err: 0, rdata: counter[(addr-R_COUNTERS)/4]};
          end else if (addr >= R_STAGE_COUNTERS && addr < R_STAGE_COUNTERS + 16 * NUM_STAGES) begin
            offset = addr - R_STAGE_COUNTERS;
            rsp = '{ack: 1, err: 0, rdata: counter[FRAME_COUNTERS+4*(offset/16)+(offset%16)/4]};
          end else if (addr >= R_ECC_LOG && addr < R_ECC_LOG + 16 * LOG_RAMS) begin
            offset = addr - R_ECC_LOG;
            ram    = int'(offset / 16);
            if (log_present(ram)) begin
              rsp.ack = 1;
              case ((offset % 16) / 4)
                0: rsp.rdata = ecc_corr_count[ram];
                1: rsp.rdata = ecc_uncorr_count[ram];
                2: rsp.rdata = 32'(ecc_addr[ram]);
                default: rsp.rdata = {15'd0, ecc_last_uncorr[ram], 6'd0, ecc_syndrome[ram]};
              endcase
            end
          end
        end
      endcase
      return rsp;
    endfunction

    // -------------------------------------------------------------------------
    // One cycle
    // -------------------------------------------------------------------------
    // Answers the register-bus request of this cycle from the state of this
    // cycle, then moves the state to the next cycle.
    function ref_rsp_t step(
        input bit req_valid, input bit req_write, input int unsigned addr, input logic [31:0] wdata,
        input bit active_bank, input frame_events_t events_prev,
        input logic [NUM_STAGES-1:0] em_hit_prev, input logic [NUM_STAGES-1:0] em_miss_prev,
        input logic [NUM_STAGES-1:0] tcm_hit_prev, input logic [NUM_STAGES-1:0] tcm_miss_prev,
        input ecc_event_t ecc_prev[NUM_RAMS], input bit maint_done, input maint_t maint_result);
      ref_rsp_t                      rsp;
      bit       [      IRQ_BITS-1:0] irq_clear;
      bit       [      IRQ_BITS-1:0] irq_set;
      bit       [      LOG_RAMS-1:0] ecc_clear;
      bit       [      LOG_RAMS-1:0] uncorr_set;
      bit                            clear_now;
      bit                            write_taken;
      bit                            bank_request;
      bit       [      IRQ_BITS-1:0] status_now;
      bit       [      IRQ_BITS-1:0] enable_now;
      logic     [FRAME_COUNTERS-1:0] frame_bits;
      int                            op;
      int                            table_code;
      int                            stage;
      int                            ram;
      maint_t                        request;

      rsp          = '{ack: 0, err: 0, rdata: '0};
      irq_clear    = '0;
      ecc_clear    = '0;
      clear_now    = 0;
      bank_request = 0;
      write_taken  = 0;
      status_now   = irq_status;
      enable_now   = irq_enable;

      // Request of this cycle, answered from the state of this cycle. A write
      // that is not refused is held for the next cycle.
      if (req_valid) begin
        rsp = read_word(addr, active_bank);
        if (req_write) begin
          rsp.rdata   = '0;
          rsp.err     = 0;
          write_taken = 1;
          case (addr)
            R_COUNTER_CLEAR: begin
              clears += 32'(wdata[0]);
            end
            R_BANK_SWITCH: begin
              if (wdata[0]) begin
                if (switch_pending) begin
                  rsp.err     = 1;
                  write_taken = 0;
                  switches_refused++;
                end else begin
                  switches_started++;
                  request = '0;
                  request.op = MOP_WRITE;
                  request.table_id = TBL_BANK;
                  requests.push_back(request);
                end
              end
            end
            R_TBL_CMD, R_TBL_INDEX: begin
              if (tbl_busy) begin
                rsp.err     = 1;
                write_taken = 0;
                busy_refusals++;
              end
            end
            U_RUNT:       unit_runt = wdata[13:0];
            U_GIANT:      unit_giant = wdata[13:0];
            U_STAGE_CTRL: unit_stage_enable = wdata[0];
            U_PG_KEY: begin
              if (switch_pending) begin
                rsp.err = 1;
              end else begin
                unit_pg_key = wdata;
              end
            end
            U_NO_READ:    rsp.err = 0;
            default: begin
              if (addr >= R_TBL_WDATA && addr < R_TBL_WDATA + 4 * TBL_WORDS && tbl_busy) begin
                rsp.err     = 1;
                write_taken = 0;
                busy_refusals++;
              end
            end
          endcase
        end
      end

      // Write of the previous cycle
      if (held_valid) begin
        case (held_addr)
          R_CTRL:           ctrl = held_data[2:0];
          R_IRQ_STATUS:     irq_clear = held_data[IRQ_BITS-1:0];
          R_IRQ_ENABLE:     irq_enable = held_data[IRQ_BITS-1:0];
          R_SCRUB_INTERVAL: scrub_interval = held_data[15:0];
          R_COUNTER_CLEAR:  clear_now = held_data[0];
          R_BANK_SWITCH:    bank_request = held_data[0];
          R_ECC_UNCORR:     ecc_clear = held_data[LOG_RAMS-1:0];
          R_TBL_CMD: begin
            op             = int'(held_data[1:0]);
            table_code     = int'(held_data[7:4]);
            stage          = int'(held_data[10:8]);
            tbl_ecc_single = 0;
            tbl_ecc_double = 0;
            if (command_valid(op, table_code, stage, tbl_index)) begin
              tbl_busy  = 1;
              tbl_done  = 0;
              tbl_error = 0;
              cmd_op    = op;
              commands_started++;
              request          = '0;
              request.op       = maint_op_e'(op);
              request.table_id = table_e'(table_code);
              request.stage    = 3'(stage);
              request.index    = tbl_index;
              for (int i = 0; i < TBL_WORDS; i++) begin
                request.data[32*i+:32] = tbl_wdata[i];
              end
              requests.push_back(request);
            end else begin
              tbl_busy  = 0;
              tbl_done  = 1;
              tbl_error = 1;
              commands_bad++;
            end
          end
          R_TBL_INDEX:      tbl_index = held_data[16:0];
          default: begin
            if (held_addr >= R_TBL_WDATA && held_addr < R_TBL_WDATA + 4 * TBL_WORDS) begin
              tbl_wdata[(held_addr-R_TBL_WDATA)/4] = held_data;
            end
          end
        endcase
      end
      held_valid = write_taken;
      held_addr  = addr;
      held_data  = wdata;

      // Returned slot
      if (maint_done) begin
        if (maint_result.table_id == TBL_BANK) begin
          switch_pending = 0;
        end else if (maint_result.op != MOP_SCRUB) begin
          tbl_busy       = 0;
          tbl_done       = 1;
          tbl_error      = !maint_result.done;
          tbl_ecc_single = maint_result.ecc_single;
          tbl_ecc_double = maint_result.ecc_double;
          if (cmd_op == 0) begin
            for (int i = 0; i < TBL_WORDS; i++) begin
              tbl_rdata[i] = maint_result.data[32*i+:32];
            end
          end
        end
      end
      if (bank_request) begin
        switch_pending = 1;
      end

      // Events of the previous cycle
      irq_set = '0;
      uncorr_set = '0;
      for (int r = 0; r < NUM_RAMS; r++) begin
        irq_set[0] |= ecc_prev[r].corrected;
        irq_set[1] |= ecc_prev[r].uncorrected;
        uncorr_set[log_number(r)] = ecc_prev[r].uncorrected;
      end
      irq_set[2] = events_prev.parse_err;
      irq_set[3] = events_prev.truncated;
      irq_set[4] = events_prev.rpt_drop_token | events_prev.rpt_drop_full
          | events_prev.rpt_drop_off;
      irq_set[5] = events_prev.rx_sb_err | events_prev.rx_runt | events_prev.rx_giant
          | events_prev.rx_bad_keep | events_prev.rx_sof_abort;
      irq_status = (irq_status & ~irq_clear) | irq_set;
      ecc_uncorr = (ecc_uncorr & ~ecc_clear) | uncorr_set;

      frame_bits = event_bits(events_prev);
      if (clear_now) begin
        foreach (counter[i]) counter[i] = 0;
      end else begin
        for (int i = 0; i < FRAME_COUNTERS; i++) begin
          counter[i] += 32'(frame_bits[i]);
        end
        for (int s = 0; s < NUM_STAGES; s++) begin
          counter[FRAME_COUNTERS+4*s+0] += 32'(em_hit_prev[s]);
          counter[FRAME_COUNTERS+4*s+1] += 32'(em_miss_prev[s]);
          counter[FRAME_COUNTERS+4*s+2] += 32'(tcm_hit_prev[s]);
          counter[FRAME_COUNTERS+4*s+3] += 32'(tcm_miss_prev[s]);
        end
      end
      for (int r = 0; r < NUM_RAMS; r++) begin
        ram = log_number(r);
        if (clear_now) begin
          ecc_corr_count[ram]   = 0;
          ecc_uncorr_count[ram] = 0;
        end else begin
          ecc_corr_count[ram] += 32'(ecc_prev[r].corrected);
          ecc_uncorr_count[ram] += 32'(ecc_prev[r].uncorrected);
        end
        if (ecc_prev[r].corrected || ecc_prev[r].uncorrected) begin
          ecc_addr[ram]        = ecc_prev[r].addr;
          ecc_syndrome[ram]    = ecc_prev[r].syndrome;
          ecc_last_uncorr[ram] = ecc_prev[r].uncorrected;
        end
      end

      irq = |(status_now & enable_now);
      cycles_since_reset++;
      return rsp;
    endfunction

  endclass

endpackage
