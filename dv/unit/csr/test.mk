UNIT_TESTS += csr_regs
csr_regs_TOP := tb_bsk_csr
csr_regs_FILES := rtl/bsk_reconfig.v rtl/bsk_counters.v rtl/bsk_csr.v dv/assert/bsk_csr_sva.sv dv/unit/csr/tb_bsk_csr.sv
csr_regs_DEFINES :=
csr_regs_PLUSARGS :=
