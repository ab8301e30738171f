// =============================================================================
// mi_tmd_util.sv : per-port utilization over fixed intervals
// =============================================================================

module mi_tmd_util
  import mi_pkg::*;
  import mi_tmd_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_tx_beat,
    input  logic [   LPORT_W-1:0] i_tx_lport,
    input  logic [KEEP_CNT_W-1:0] i_tx_bytes,
    input  logic [INTERVAL_W-1:0] i_interval,
    input  logic [       K_W-1:0] i_k,
    input  logic [   LPORT_W-1:0] i_lport,
    output logic [    WORD_W-1:0] o_util_word
);

  // ===========================================================================
  // Interval counter
  // ===========================================================================
  // The length is sampled in the last cycle of an interval, so a new
  // UTIL_INTERVAL value applies from the next interval on.
  logic [INTERVAL_W-1:0] remaining_r;
  logic                  interval_end;

  assign interval_end = (remaining_r == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      remaining_r <= UTIL_INTERVAL_RESET - 1'b1;
    end else if (interval_end) begin
      remaining_r <= (i_interval == '0) ? '0 : i_interval - 1'b1;
    end else begin
      remaining_r <= remaining_r - 1'b1;
    end
  end

  // ===========================================================================
  // Input register
  // ===========================================================================
  // The beat inputs come from the output handshake and a popcount of its
  // keep, so they are registered first. The interval end and its weight are
  // delayed with them and the counts run one cycle behind the counter.
  logic                  beat_r;
  logic [   LPORT_W-1:0] beat_lport_r;
  logic [KEEP_CNT_W-1:0] beat_bytes_r;
  logic                  end_r;
  logic [       K_W-1:0] end_k_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_r  <= 1'b0;
      end_r   <= 1'b0;
      end_k_r <= '0;
    end else begin
      beat_r  <= i_tx_beat;
      end_r   <= interval_end;
      end_k_r <= i_k;
    end
  end

  always_ff @(posedge i_clk) begin
    beat_lport_r <= i_tx_lport;
    beat_bytes_r <= i_tx_bytes;
  end

  // ===========================================================================
  // Byte counts
  // ===========================================================================
  // A beat in the last cycle of an interval still counts towards it, so the
  // closing count is the running count plus that beat.
  logic [NUM_LPORTS-1:0][UTIL_COUNT_W-1:0] count_r;
  logic [NUM_LPORTS-1:0][UTIL_COUNT_W-1:0] closing_r;
  logic [NUM_LPORTS-1:0][UTIL_COUNT_W-1:0] count_plus_beat;
  logic                                    close_pending_r;
  logic [       K_W-1:0]                   close_k_r;

  for (genvar p = 0; p < NUM_LPORTS; p++) begin : g_count
    assign count_plus_beat[p] = count_r[p] +
        ((beat_r && beat_lport_r == LPORT_W'(p)) ? UTIL_COUNT_W'(beat_bytes_r) : '0);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r         <= '0;
      closing_r       <= '0;
      close_pending_r <= 1'b0;
      close_k_r       <= '0;
    end else begin
      close_pending_r <= end_r;
      if (end_r) begin
        count_r   <= '0;
        closing_r <= count_plus_beat;
        close_k_r <= end_k_r;
      end else begin
        count_r <= count_plus_beat;
      end
    end
  end

  // ===========================================================================
  // Averages
  // ===========================================================================
  // Updated two cycles after the interval ends and visible one cycle later.
  // A frame reads them two cycles after its time sample, so it sees every
  // interval that ended before the sample cycle and none that ended in it.
  logic [NUM_LPORTS-1:0][UTIL_W-1:0] util_r;
  logic [NUM_LPORTS-1:0][UTIL_W-1:0] util_stepped;

  for (genvar p = 0; p < NUM_LPORTS; p++) begin : g_average
    mi_tmd_avg_step #(
        .WIDTH(UTIL_W)
    ) u_step (
        .i_average(util_r[p]),
        .i_sample ({closing_r[p], FRAC_W'(0)}),
        .i_k      (close_k_r),
        .o_average(util_stepped[p])
    );
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      util_r <= '0;
    end else if (close_pending_r) begin
      util_r <= util_stepped;
    end
  end

  // ===========================================================================
  // Read port
  // ===========================================================================
  // Bits 39:8 of the average. An average never passes its largest sample,
  // one interval of full beats, so these bits need no saturation.
  logic [WORD_W-1:0] util_word_r;

  always_ff @(posedge i_clk) begin
    util_word_r <= WORD_W'(util_r[i_lport][UTIL_W-1:FRAC_W]);
  end

  assign o_util_word = util_word_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  if (UTIL_W - FRAC_W > WORD_W) begin : g_word_check
    $error("mi_tmd_util: the port average does not fit the Util word");
  end

  a_beat_bytes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_tx_beat |-> 32'(i_tx_bytes) <= BEAT_BYTES)
  else $error("mi_tmd_util: output beat with more bytes than a beat holds");

  for (genvar p = 0; p < NUM_LPORTS; p++) begin : g_bound
    a_count_wrap :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) count_plus_beat[p] >= count_r[p])
    else $error("mi_tmd_util: port %0d byte count wrapped", p);
  end

  a_update_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) close_pending_r |-> $past(
      interval_end, 2
  ))
  else $error("mi_tmd_util: average update without an interval end");

endmodule
