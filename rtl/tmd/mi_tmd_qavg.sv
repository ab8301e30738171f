// =============================================================================
// mi_tmd_qavg.sv : per-queue average of the dequeue depth
// =============================================================================

module mi_tmd_qavg
  import mi_pkg::*;
  import mi_tmd_pkg::*;
(
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_update,
    input  logic [  QID_W-1:0] i_qid,
    input  logic [DEPTH_W-1:0] i_depth,
    input  logic [    K_W-1:0] i_k,
    output logic [  AVG_W-1:0] o_average
);

  // ===========================================================================
  // Read stage
  // ===========================================================================
  logic [NUM_QUEUES-1:0][AVG_W-1:0] average_r;
  logic                             read_update_r;
  logic [     QID_W-1:0]            read_qid_r;
  logic [   DEPTH_W-1:0]            read_depth_r;
  logic [     AVG_W-1:0]            read_average_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_update_r <= 1'b0;
    end else begin
      read_update_r <= i_update;
    end
  end

  always_ff @(posedge i_clk) begin
    read_qid_r     <= i_qid;
    read_depth_r   <= i_depth;
    read_average_r <= average_r[i_qid];
  end

  // ===========================================================================
  // Update stage
  // ===========================================================================
  // The array is written at the end of this stage, one cycle after the next
  // frame has read it, so that frame takes the result from result_r instead.
  logic             result_update_r;
  logic [QID_W-1:0] result_qid_r;
  logic [AVG_W-1:0] result_r;
  logic             forward;
  logic [AVG_W-1:0] operand;
  logic [AVG_W-1:0] sample;
  logic [AVG_W-1:0] stepped;
  logic [AVG_W-1:0] result_nxt;

  assign forward = result_update_r && (result_qid_r == read_qid_r);
  assign operand = forward ? result_r : read_average_r;
  assign sample  = {read_depth_r, FRAC_W'(0)};

  mi_tmd_avg_step #(
      .WIDTH(AVG_W)
  ) u_step (
      .i_average(operand),
      .i_sample (sample),
      .i_k      (i_k),
      .o_average(stepped)
  );

  // A skipped frame carries the current average without changing it
  assign result_nxt = read_update_r ? stepped : operand;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      average_r       <= '0;
      result_update_r <= 1'b0;
      result_qid_r    <= '0;
      result_r        <= '0;
    end else begin
      if (read_update_r) begin
        average_r[read_qid_r] <= stepped;
      end
      result_update_r <= read_update_r;
      result_qid_r    <= read_qid_r;
      result_r        <= result_nxt;
    end
  end

  assign o_average = result_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  localparam logic [AVG_W-1:0] AVG_MAX = {{DEPTH_W{1'b1}}, FRAC_W'(0)};

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_bound
    a_average_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) average_r[q] <= AVG_MAX)
    else $error("mi_tmd_qavg: queue %0d average above the largest sample", q);
  end

  // The forwarded value is the one the array now holds
  a_forward :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      result_update_r |-> average_r[result_qid_r] == result_r)
  else $error("mi_tmd_qavg: forwarded average differs from the stored one");

endmodule
