UNIT_TESTS += pipe_load
pipe_load_TOP := tb_bsk_load_pipe
pipe_load_FILES := rtl/bsk_load_pipe_agu.v rtl/bsk_load_pipe_tag.v rtl/bsk_load_pipe_fwd.v rtl/bsk_load_pipe_out.v rtl/bsk_load_pipe.v dv/assert/bsk_load_pipe_sva.sv dv/unit/pipe/tb_bsk_load_pipe.sv
pipe_load_DEFINES :=
pipe_load_PLUSARGS :=

UNIT_TESTS += pipe_store
pipe_store_TOP := tb_bsk_store_pipe
pipe_store_FILES := rtl/bsk_store_pipe.v dv/assert/bsk_store_pipe_sva.sv dv/unit/pipe/tb_bsk_store_pipe.sv
pipe_store_DEFINES :=
pipe_store_PLUSARGS :=

UNIT_TESTS += pipe_result
pipe_result_TOP := tb_bsk_load_pipe_result
pipe_result_FILES := $(filter-out dv/unit/pipe/tb_bsk_load_pipe.sv,$(pipe_load_FILES)) dv/unit/pipe/tb_bsk_load_pipe_result.sv
pipe_result_DEFINES :=
pipe_result_PLUSARGS :=

UNIT_TESTS += pipe_kept
pipe_kept_TOP := tb_bsk_load_pipe
pipe_kept_FILES := $(pipe_load_FILES)
pipe_kept_DEFINES :=
pipe_kept_BUILD := pipe_load
pipe_kept_PLUSARGS := +kept
