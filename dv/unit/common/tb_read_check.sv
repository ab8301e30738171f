// =============================================================================
// tb_read_check.sv : RAM read data against the expected word
// =============================================================================

module tb_read_check #(
    parameter int WIDTH   = 32,
    parameter int LAG     = 1,
    parameter int CASE_ID = 0
) (
    input  logic             i_clk,
    input  logic             i_read,
    input  logic             i_known,
    input  logic [WIDTH-1:0] i_expected,
    input  logic [WIDTH-1:0] i_data,
    output int               o_reads_checked
);

  logic                    read_r     [LAG];
  logic                    known_r    [LAG];
  logic        [WIDTH-1:0] expected_r [LAG];
  logic                    have_value;
  logic        [WIDTH-1:0] last_value;
  int unsigned             op;

  initial begin
    for (int i = 0; i < LAG; i++) begin
      read_r[i]     = 1'b0;
      known_r[i]    = 1'b0;
      expected_r[i] = '0;
    end
    have_value      = 1'b0;
    last_value      = '0;
    op              = 0;
    o_reads_checked = 0;
  end

  // The request is sampled at the edge that issues it
  always @(posedge i_clk) begin
    read_r[0]     <= i_read;
    known_r[0]    <= i_known;
    expected_r[0] <= i_expected;
    for (int i = 1; i < LAG; i++) begin
      read_r[i]     <= read_r[i-1];
      known_r[i]    <= known_r[i-1];
      expected_r[i] <= expected_r[i-1];
    end
  end

  // A read gives its word LAG cycles later, and the data holds until the
  // next read
  always @(negedge i_clk) begin
    op <= op + 1;
    if (read_r[LAG-1]) begin
      if (known_r[LAG-1] && i_data !== expected_r[LAG-1]) begin
        $error("case %0d op %0d: read data %h, expected %h", CASE_ID, op, i_data,
               expected_r[LAG-1]);
      end
      o_reads_checked <= o_reads_checked + int'(known_r[LAG-1]);
      have_value      <= 1'b1;
      last_value      <= i_data;
    end else if (have_value && i_data !== last_value) begin
      $error("case %0d op %0d: read data changed without a read", CASE_ID, op);
    end
  end

endmodule
