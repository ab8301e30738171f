rtl/csr/mi_csr_pkg.sv
rtl/csr/mi_csr_axil.sv
rtl/csr/mi_csr_global.sv
rtl/csr/mi_csr_table.sv
rtl/csr/mi_csr_maint.sv
rtl/csr/mi_csr_scrub.sv
rtl/csr/mi_csr_sweep.sv
rtl/csr/mi_csr_counters.sv
rtl/csr/mi_csr_ecc_log.sv
rtl/csr/mi_csr.sv
