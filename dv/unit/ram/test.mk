UNIT_TESTS += ram_model
ram_model_TOP := tb_bsk_ram
ram_model_FILES := rtl/bsk_ram_1p.v rtl/bsk_ram_1r1w.v dv/unit/ram/tb_ram_1p_harness.sv dv/unit/ram/tb_ram_1r1w_harness.sv dv/unit/ram/tb_bsk_ram.sv
ram_model_DEFINES :=
ram_model_PLUSARGS :=

UNIT_TESTS += ram_asap7
ram_asap7_TOP := tb_bsk_ram
ram_asap7_FILES := rtl/asap7/bsk_ram_1p.v rtl/asap7/bsk_ram_1r1w.v dv/unit/ram/fakeram_256x64.sv dv/unit/ram/fakeregfile_64x64.sv dv/unit/ram/fakeregfile_128x64.sv dv/unit/ram/tb_ram_1p_harness.sv dv/unit/ram/tb_ram_1r1w_harness.sv dv/unit/ram/tb_bsk_ram.sv
ram_asap7_DEFINES :=
ram_asap7_PLUSARGS :=
