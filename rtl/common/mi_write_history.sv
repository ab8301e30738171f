// =============================================================================
// mi_write_history.sv : recent RAM writes forwarded to a late read
// =============================================================================

module mi_write_history #(
    parameter int KEY_W  = 8,
    parameter int DATA_W = 8,
    parameter int DEPTH  = 2
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    // Write on the RAM port in this cycle
    input  logic              i_wr_valid,
    input  logic [ KEY_W-1:0] i_wr_key,
    input  logic [DATA_W-1:0] i_wr_data,
    // Read to resolve
    input  logic [ KEY_W-1:0] i_rd_key,
    input  logic [DATA_W-1:0] i_rd_data,
    output logic [DATA_W-1:0] o_rd_data,
    output logic              o_rd_hit
);

  if (DEPTH < 2) begin : g_depth_check
    $error("mi_write_history: DEPTH must be at least 2");
  end

  // ===========================================================================
  // History
  // ===========================================================================
  // hist_*_r[j] holds the write that was on the port j cycles ago. Together
  // with the write of this cycle they are the DEPTH newest writes.
  logic [DEPTH-1:1]             hist_valid_r;
  logic [DEPTH-1:1][ KEY_W-1:0] hist_key_r;
  logic [DEPTH-1:1][DATA_W-1:0] hist_data_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hist_valid_r <= '0;
    end else begin
      hist_valid_r[1] <= i_wr_valid;
      for (int j = 2; j < DEPTH; j++) begin
        hist_valid_r[j] <= hist_valid_r[j-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    hist_key_r[1]  <= i_wr_key;
    hist_data_r[1] <= i_wr_data;
    for (int j = 2; j < DEPTH; j++) begin
      hist_key_r[j]  <= hist_key_r[j-1];
      hist_data_r[j] <= hist_data_r[j-1];
    end
  end

  // ===========================================================================
  // Select
  // ===========================================================================
  // Newest match wins
  always_comb begin
    o_rd_data = i_rd_data;
    o_rd_hit  = 1'b0;
    for (int j = DEPTH - 1; j >= 1; j--) begin
      if (hist_valid_r[j] && (hist_key_r[j] == i_rd_key)) begin
        o_rd_data = hist_data_r[j];
        o_rd_hit  = 1'b1;
      end
    end
    if (i_wr_valid && (i_wr_key == i_rd_key)) begin
      o_rd_data = i_wr_data;
      o_rd_hit  = 1'b1;
    end
  end

endmodule
