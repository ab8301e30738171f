// =============================================================================
// tmd.f : telemetry metadata unit
// =============================================================================
rtl/tmd/mi_tmd_pkg.sv
rtl/tmd/mi_hop_latency.sv
rtl/tmd/mi_tmd_avg_step.sv
rtl/tmd/mi_tmd_regs.sv
rtl/tmd/mi_tmd_qavg.sv
rtl/tmd/mi_tmd_util.sv
rtl/tmd/mi_tmd_pack.sv
rtl/tmd/mi_tmd_decide.sv
rtl/tmd/mi_tmd.sv
