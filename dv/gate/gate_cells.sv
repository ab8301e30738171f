// =============================================================================
// gate_cells.sv : ASAP7 flop models for Verilator gate tests
// =============================================================================

`timescale 1ns / 10ps

// The platform models build their flops from a table primitive, which is
// compiled by Verilator into a level-sensitive blocking assignment on the
// clock. Scheduled among the gates, such a flop can take the value that
// another flop took at the same edge. These models keep the cell ports and
// functions and update with nonblocking assignments instead.

// =============================================================================
// Rising edge
// =============================================================================
module DFFHQNx1_ASAP7_75t_R (
    output logic QN,
    input  logic D,
    input  logic CLK
);
  always_ff @(posedge CLK) QN <= !D;
endmodule

module DFFHQNx2_ASAP7_75t_R (
    output logic QN,
    input  logic D,
    input  logic CLK
);
  always_ff @(posedge CLK) QN <= !D;
endmodule

module DFFHQNx3_ASAP7_75t_R (
    output logic QN,
    input  logic D,
    input  logic CLK
);
  always_ff @(posedge CLK) QN <= !D;
endmodule

module DFFHQx4_ASAP7_75t_R (
    output logic Q,
    input  logic D,
    input  logic CLK
);
  always_ff @(posedge CLK) Q <= D;
endmodule

// =============================================================================
// Falling edge
// =============================================================================
module DFFLQNx1_ASAP7_75t_R (
    output logic QN,
    input  logic D,
    input  logic CLK
);
  always_ff @(negedge CLK) QN <= !D;
endmodule

module DFFLQNx2_ASAP7_75t_R (
    output logic QN,
    input  logic D,
    input  logic CLK
);
  always_ff @(negedge CLK) QN <= !D;
endmodule

module DFFLQNx3_ASAP7_75t_R (
    output logic QN,
    input  logic D,
    input  logic CLK
);
  always_ff @(negedge CLK) QN <= !D;
endmodule

module DFFLQx4_ASAP7_75t_R (
    output logic Q,
    input  logic D,
    input  logic CLK
);
  always_ff @(negedge CLK) Q <= D;
endmodule
