// =============================================================================
// tb_case_control.sv : watchdog and verdict for case testbenches
// =============================================================================

// The clock stays a variable of the top, set low at time zero. Driven through
// an output port it can show a falling edge at time zero under random initial
// state, which starts the cases before their first reset edge.
module tb_case_control #(
    parameter int NUM_CASES   = 1,
    parameter int CYCLE_LIMIT = 100_000
) (
    input logic                 i_clk,
    input logic [NUM_CASES-1:0] i_done
);

  int unsigned cycle;
  int unsigned cycle_limit;

  // ===========================================================================
  // Watchdog
  // ===========================================================================
  initial cycle_limit = mi_tb_pkg::max_cycles(CYCLE_LIMIT);

  always @(posedge i_clk) begin
    cycle <= cycle + 1;
    if (cycle > cycle_limit) begin
      $fatal(1, "watchdog: no completion after %0d cycles", cycle);
    end
  end

  // ===========================================================================
  // Macro census and verdict
  // ===========================================================================
  task automatic wait_for_cases();
    @(negedge i_clk);
    wait (&i_done);
  endtask

  // +macros asks for the census, which only a macro build can give
  function automatic bit census_requested();
    if (!$test$plusargs("macros")) begin
      return 1'b0;
    end
`ifndef MI_ASAP7_MACROS
    $fatal(1, "+macros given to a build without MI_ASAP7_MACROS");
`endif
    return 1'b1;
  endfunction

  task automatic expect_instances(input string name, input int expected);
`ifdef MI_ASAP7_MACROS
    if (mi_macro_model_pkg::instance_count(name) != expected) begin
      $error("%s: %0d instances, expected %0d", name, mi_macro_model_pkg::instance_count(name),
             expected);
    end
`else
    $error("%s: no macro models in this build, expected %0d instances", name, expected);
`endif
  endtask

  task automatic finish_cases(input string bench);
    $display("%s: %0d cases done in %0d cycles", bench, NUM_CASES, cycle);
    $display("TEST PASSED");
    $finish;
  endtask

endmodule
