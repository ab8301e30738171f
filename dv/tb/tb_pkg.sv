// ============================================================================
// tb_pkg.sv : top-level testbench classes and shared state
// ============================================================================

package tb_pkg;

  `include "mi_model_dpi.svh"

  // ==========================================================================
  // Testbench helpers in C
  // ==========================================================================

  import "DPI-C" function int tb_pcap_read(input string path);
  import "DPI-C" function int tb_pcap_len(input int index);
  import "DPI-C" function int tb_pcap_byte(
    input int index,
    input int offset
  );
  import "DPI-C" function longint tb_meta(
    input int     index,
    input string  key,
    input longint fallback
  );
  import "DPI-C" function int tb_pcap_write_open(
    input int    handle,
    input string path
  );
  import "DPI-C" function void tb_pcap_write_byte(
    input int handle,
    input int value
  );
  import "DPI-C" function int tb_pcap_write_end(
    input int     handle,
    input longint time_ns
  );
  import "DPI-C" function int tb_pcap_write_close(input int handle);

  import "DPI-C" function void tb_prog_clear();
  import "DPI-C" function int tb_prog_count();
  import "DPI-C" function int unsigned tb_prog_addr(input int index);
  import "DPI-C" function int unsigned tb_prog_data(input int index);
  import "DPI-C" function void tb_prog_default_parse(
    input int bank,
    input int shim_port,
    input int dscp_value,
    input int dscp_mask
  );
  import "DPI-C" function void tb_prog_bank_switch();
  import "DPI-C" function void tb_prog_stage_enable(
    input int stage,
    input int enable
  );
  import "DPI-C" function void tb_prog_stage_default(
    input int          stage,
    input int          action,
    input int unsigned data  [4]
  );
  import "DPI-C" function void tb_prog_stage_keys(
    input int          stage,
    input int unsigned em_sel  [4],
    input int unsigned em_mask [4],
    input int unsigned tcm_sel [4],
    input int unsigned tcm_mask[4]
  );
  import "DPI-C" function void tb_prog_sal_ctrl(
    input int stage,
    input int index_word,
    input int out_cont,
    input int out_enable,
    input int pred_bit,
    input int pred_enable
  );
  import "DPI-C" function void tb_prog_sal_instr(
    input int              stage,
    input int              number,
    input longint unsigned instr
  );
  import "DPI-C" function longint unsigned tb_prog_sal_word(
    input int unsigned cmp_opnd,
    input int          cmp,
    input int unsigned lo_opnd,
    input int          lo_true,
    input int          lo_false,
    input int unsigned hi_opnd,
    input int          hi_true,
    input int          hi_false,
    input int          out_sel
  );
  import "DPI-C" function int unsigned tb_prog_opnd(
    input int kind,
    input int index
  );
  import "DPI-C" function int unsigned tb_prog_op(
    input int          code,
    input int          dst,
    input int unsigned a,
    input int unsigned b,
    input int          pred
  );
  import "DPI-C" function void tb_prog_program(
    input int          stage,
    input int          number,
    input int unsigned ops       [16],
    input int          sal_enable,
    input int          sal_instr
  );

  import "DPI-C" function void tb_prog_tcam(
    input int          stage,
    input int          entry,
    input int unsigned value [4],
    input int unsigned mask  [4],
    input int          valid,
    input int          action,
    input int unsigned data  [4]
  );
  import "DPI-C" function void tb_prog_em_clear();
  import "DPI-C" function int tb_prog_em_insert(
    input int          stage,
    input int unsigned key   [4],
    input int          action,
    input int unsigned data  [4]
  );
  import "DPI-C" function void tb_prog_table_write(
    input int          table_code,
    input int          stage,
    input int          index,
    input int unsigned words     [17],
    input int          count
  );
  import "DPI-C" function void tb_prog_table_read(
    input int table_code,
    input int stage,
    input int index
  );
  import "DPI-C" function int tb_prog_em_row(
    input int          bank,
    input int unsigned key [4]
  );
  import "DPI-C" function int unsigned tb_prog_flow_hash(
    input int unsigned words[4],
    input int          count
  );

  // ==========================================================================
  // Constants
  // ==========================================================================

  localparam int BUS_BYTES = 128;
  localparam int BUS_BITS = 1024;
  localparam int KEEP_WORDS = 4;
  localparam int DATA_WORDS = 32;
`ifdef MI_REDUCED
  localparam int SAMPLE_DELAY = 37;
`else
  localparam int SAMPLE_DELAY = 77;
`endif
  localparam int MAX_BEATS = 80;
  localparam int LOCAL_PORTS = 8;
  localparam int SWEEP_CYCLES = 16384;
  localparam int UTIL_DEFAULT = 'h10000;
  localparam int RPT_SEQ_BYTE = 46;
  localparam real CLOCK_MHZ = 360.0;

  // Ports closed around a reset (Datasheet, section 12): input ports by
  // their ready, output ports and the interrupt by their valid. Every port
  // is closed from the first cycle with i_rst_n low, and the units leave
  // reset RST_LAT cycles after the first cycle with i_rst_n high, still
  // closed. The input then waits for the sweep.
  localparam int PORTS = 9;
  localparam int PORT_S = 0;
  localparam int PORT_AW = 1;
  localparam int PORT_W = 2;
  localparam int PORT_AR = 3;
  localparam int PORT_B = 4;
  localparam int PORT_R = 5;
  localparam int PORT_M = 6;
  localparam int PORT_RPT = 7;
  localparam int PORT_IRQ = 8;
  localparam string PORT_NAMES[PORTS] = '{
      "s_axis",
      "AW",
      "W",
      "AR",
      "B",
      "R",
      "m_axis",
      "r_axis",
      "irq"
  };
  localparam string PORT_SIGNALS[PORTS] = '{
      "o_s_tready",
      "o_axil_awready",
      "o_axil_wready",
      "o_axil_arready",
      "o_axil_bvalid",
      "o_axil_rvalid",
      "o_m_tvalid",
      "o_r_tvalid",
      "o_irq"
  };
  localparam int RESET_LATENCY = 2;
  localparam int PORT_OPEN = RESET_LATENCY + 1;
  localparam int GATE_FALL[PORTS] = '{0, 0, 0, 0, 0, 0, 0, 0, 0};
  localparam int OPEN_RELEASE[PORTS] = '{
      RESET_LATENCY + SWEEP_CYCLES + 1,
      PORT_OPEN,
      PORT_OPEN,
      PORT_OPEN,
      PORT_OPEN,
      PORT_OPEN,
      PORT_OPEN,
      PORT_OPEN,
      PORT_OPEN
  };

  // Register map
  localparam bit [15:0] REG_ID = 16'h0000;
  localparam bit [15:0] REG_VERSION = 16'h0004;
  localparam bit [15:0] REG_CTRL = 16'h0008;
  localparam bit [15:0] REG_STATUS = 16'h000C;
  localparam bit [15:0] REG_IRQ_STATUS = 16'h0010;
  localparam bit [15:0] REG_IRQ_ENABLE = 16'h0014;
  localparam bit [15:0] REG_SCRUB_INTERVAL = 16'h0018;
  localparam bit [15:0] REG_COUNTER_CLEAR = 16'h001C;
  localparam bit [15:0] REG_BANK_SWITCH = 16'h0020;
  localparam bit [15:0] REG_ECC_UNCORR = 16'h0024;
  localparam bit [15:0] REG_RUNT_LIMIT = 16'h0100;
  localparam bit [15:0] REG_GIANT_LIMIT = 16'h0104;
  localparam bit [15:0] REG_TBL_CMD = 16'h0300;
  localparam bit [15:0] REG_TBL_INDEX = 16'h0304;
  localparam bit [15:0] REG_TBL_STATUS = 16'h0308;
  localparam bit [15:0] REG_TBL_WDATA = 16'h0340;
  localparam bit [15:0] REG_TBL_RDATA = 16'h03A0;
  localparam bit [15:0] REG_NODE_ID = 16'h0400;
  localparam bit [15:0] REG_QAVG_K = 16'h0404;
  localparam bit [15:0] REG_UTIL_K = 16'h0408;
  localparam bit [15:0] REG_UTIL_INTERVAL = 16'h040C;
  localparam bit [15:0] REG_TMD_USER_CONT = 16'h0410;
  localparam bit [15:0] REG_REPORT_BITMAP = 16'h0414;
  localparam bit [15:0] REG_SINK_PORTS = 16'h0418;
  localparam bit [15:0] REG_MTU = 16'h0420;
  localparam bit [15:0] REG_FW_HASH_SEL = 16'h0500;
  localparam bit [15:0] REG_FW_LAT_SHIFT = 16'h0530;
  localparam bit [15:0] REG_FW_REFRESH = 16'h0540;
  localparam bit [15:0] REG_FW_TIME_SHIFT = 16'h0544;
  localparam bit [15:0] REG_RPT_BASE = 16'h0600;
  localparam bit [15:0] REG_RPT_STRIDE = 16'h0040;
  localparam bit [15:0] REG_RPT_RATE = 16'h002C;
  localparam bit [15:0] REG_RPT_BURST = 16'h0030;
  localparam bit [15:0] REG_RPT_SEQ = 16'h0034;
  localparam bit [15:0] REG_COUNTERS = 16'h0800;
  localparam bit [15:0] REG_RX_DISCARD = 16'h0818;
  localparam bit [15:0] REG_RPT_SENT = 16'h0838;
  localparam bit [15:0] REG_RPT_DROP_TOKEN = 16'h083C;
  localparam bit [15:0] REG_RPT_DROP_FULL = 16'h0840;
  localparam bit [15:0] REG_RPT_DROP_OFF = 16'h0844;
  localparam bit [15:0] REG_SINK_STRIP = 16'h0848;
  localparam bit [15:0] REG_SINK_ERR = 16'h084C;
  localparam bit [15:0] REG_STAGE_COUNTERS = 16'h0880;
  localparam bit [15:0] REG_ECC_LOG = 16'h0A00;
  localparam bit [15:0] REG_STAGE_BASE = 16'h1000;
  localparam bit [15:0] REG_BANK_BASE = 16'h2000;

  localparam int STATUS_SWEEP_BUSY = 0;
  localparam int STATUS_ACTIVE_BANK = 1;
  localparam int STATUS_SWITCH_PENDING = 2;
  localparam int STATUS_TABLE_BUSY = 3;
  localparam int TBL_STATUS_BUSY = 0;

  localparam bit [1:0] RESP_OKAY = 2'b00;
  localparam bit [1:0] RESP_SLVERR = 2'b10;

  // Output captures
  localparam int PCAP_FRAMES = 0;
  localparam int PCAP_REPORTS = 1;

  // ==========================================================================
  // Shared state
  // ==========================================================================

  event tick;
  longint cycle;
  int unsigned error_count;
  int unsigned error_limit = 20;
  bit stop_request;
  bit irq_level;
  bit input_ready;

  function automatic void tb_error(string text);
    error_count++;
    $display("ERROR [cycle %0d] %s", cycle, text);
    if (error_count >= error_limit) begin
      stop_request = 1'b1;
    end
  endfunction

  function automatic void tb_note(string text);
    $display("NOTE  [cycle %0d] %s", cycle, text);
  endfunction

  function automatic int popcount(logic [BUS_BYTES-1:0] keep);
    int count = 0;
    for (int i = 0; i < BUS_BYTES; i++) begin
      count += int'(keep[i]);
    end
    return count;
  endfunction

  // Number of words an instruction bitmap gives
  function automatic int bitmap_words(bit [15:0] bitmap);
    int words = 0;
    for (int b = 6; b < 16; b++) begin
      if (bitmap[b]) begin
        words += (b == 10 || b == 11) ? 2 : 1;
      end
    end
    return words;
  endfunction

  `include "tb_ecc.svh"
  `include "tb_frame.svh"
  `include "tb_tm.svh"
  `include "tb_sink.svh"
  `include "tb_axil.svh"
  `include "tb_gate.svh"
  `include "tb_cover.svh"
  `include "tb_env.svh"
  `include "tb_test.svh"

endpackage
