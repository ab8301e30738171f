// =============================================================================
// coverage_exclusions.vlt : code left out of the coverage figure
// =============================================================================
`verilator_config

// Each exclusion is a coverage_off line with its reason above it. Line
// numbers follow the RTL, so an edit of an excluded file updates them.
