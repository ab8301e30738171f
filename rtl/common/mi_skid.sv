// =============================================================================
// mi_skid.sv : two-entry register slice for a stream
// =============================================================================

module mi_skid #(
    parameter int WIDTH = 32
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    // Upstream
    input  logic             i_valid,
    output logic             o_ready,
    input  logic [WIDTH-1:0] i_data,
    // Downstream
    output logic             o_valid,
    input  logic             i_ready,
    output logic [WIDTH-1:0] o_data
);

  // ===========================================================================
  // Entries
  // ===========================================================================
  // The upstream ready is the registered state of the spare entry, so i_ready
  // reaches only the output entry and the two valid bits. The spare entry
  // loads on every push and is marked full only when the output entry stalls.
  logic             out_valid_r;
  logic [WIDTH-1:0] out_data_r;
  logic             spare_valid_r;
  logic [WIDTH-1:0] spare_data_r;

  logic             push;
  logic             advance;

  assign o_ready = !spare_valid_r;
  assign push    = i_valid && !spare_valid_r;
  assign advance = !out_valid_r || i_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r   <= 1'b0;
      spare_valid_r <= 1'b0;
    end else if (advance) begin
      out_valid_r   <= spare_valid_r || push;
      spare_valid_r <= 1'b0;
    end else if (push) begin
      spare_valid_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (push) begin
      spare_data_r <= i_data;
    end
    if (advance) begin
      out_data_r <= spare_valid_r ? spare_data_r : i_data;
    end
  end

  assign o_valid = out_valid_r;
  assign o_data  = out_data_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  a_in_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && !o_ready |=> i_valid && $stable(
      i_data
  ))
  else $error("mi_skid: upstream beat changed while not accepted");

  a_out_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && !i_ready |=> o_valid && $stable(
      o_data
  ))
  else $error("mi_skid: output beat changed while not accepted");

  a_spare_behind_out :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) spare_valid_r |-> out_valid_r)
  else $error("mi_skid: spare entry full with the output entry empty");

  a_ready_after_stall :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) spare_valid_r && i_ready |=> o_ready)
  else $error("mi_skid: upstream held back after the output moved");

endmodule
