// =============================================================================
// tb_read_check.sv : RAM read data against the expected word
// =============================================================================

module tb_read_check #(
    parameter int WIDTH   = 32,
    parameter int CASE_ID = 0
) (
    input  logic             i_clk,
    input  logic             i_read,
    input  logic             i_known,
    input  logic [WIDTH-1:0] i_expected,
    input  logic [WIDTH-1:0] i_data,
    output int               o_reads_checked
);

  logic                    read_r;
  logic                    known_r;
  logic        [WIDTH-1:0] expected_r;
  logic                    have_value;
  logic        [WIDTH-1:0] last_value;
  int unsigned             op;

  initial begin
    read_r          = 1'b0;
    known_r         = 1'b0;
    expected_r      = '0;
    have_value      = 1'b0;
    last_value      = '0;
    op              = 0;
    o_reads_checked = 0;
  end

  // The request is sampled at the edge that issues it
  always @(posedge i_clk) begin
    read_r     <= i_read;
    known_r    <= i_known;
    expected_r <= i_expected;
  end

  // A read gives its word one cycle later, and the data holds until the
  // next read
  always @(negedge i_clk) begin
    op <= op + 1;
    if (read_r) begin
      if (known_r && i_data !== expected_r) begin
        $error("case %0d op %0d: read data %h, expected %h", CASE_ID, op, i_data, expected_r);
      end
      o_reads_checked <= o_reads_checked + int'(known_r);
      have_value      <= 1'b1;
      last_value      <= i_data;
    end else if (have_value && i_data !== last_value) begin
      $error("case %0d op %0d: read data changed without a read", CASE_ID, op);
    end
  end

endmodule
