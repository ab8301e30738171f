// =============================================================================
// coverage_exclusions.vlt : code left out of the coverage figure
// =============================================================================
`verilator_config

// Each exclusion is a coverage_off line with its reason above it. Line
// numbers follow the RTL, so an edit of an excluded file updates them.

// -----------------------------------------------------------------------------
// False loops under coverage
// -----------------------------------------------------------------------------
// Each of these blocks sets the input of a SECDED encoder and, on this line,
// reads the encoder output into the RAM write data. A coverage counter on the
// line stops Verilator from splitting the block, which then reads as a
// combinational loop (UNOPTFLAT) and fails the build. The line holds no
// branch, and the block and its branches are still counted.
coverage_off -file "*rtl/stage/mi_tcm.sv" -lines 235
coverage_off -file "*rtl/stage/mi_act.sv" -lines 101
coverage_off -file "*rtl/stage/mi_em_bank.sv" -lines 105
