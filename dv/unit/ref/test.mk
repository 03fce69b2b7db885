UNIT_TESTS += ref_split_store
ref_split_store_TOP := tb_ref_split_store
ref_split_store_FILES := dv/tb/bsk_mem_pkg.sv dv/tb/bsk_tb_pkg.sv dv/tb/ref/bsk_vm_pkg.sv dv/tb/ref/bsk_ref_pkg.sv dv/unit/ref/tb_ref_split_store.sv
ref_split_store_DEFINES :=
ref_split_store_PLUSARGS :=
