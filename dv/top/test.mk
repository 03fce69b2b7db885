# Top-level tests of bsk_lsu
# Every test runs one shared testbench binary and picks its program with +test.

TOP_TB_FILES := -f rtl/bsk_lsu.f $(wildcard dv/assert/*_sva.sv) \
  dv/tb/bsk_mem_pkg.sv dv/tb/bsk_tb_pkg.sv dv/tb/ref/bsk_ref_pkg.sv \
  dv/tb/core/bsk_core_pkg.sv dv/tb/core/bsk_core_if.sv \
  dv/tb/l2/bsk_l2_model.sv dv/tb/walker/bsk_walker_model.sv dv/tb/tb_top.sv

# The L2 model's uncached range follows the PMA table
TOP_L2_ARGS := +l2_unc_base=0 +l2_unc_size=10000000
TOP_AGENT_ARGS := $(TOP_L2_ARGS) +l2_agent_permille=5

TOP_TESTS += top_smoke
top_smoke_TOP := tb_top
top_smoke_FILES := $(TOP_TB_FILES)
top_smoke_DEFINES :=
top_smoke_BUILD := top_tb
top_smoke_PLUSARGS := +test=smoke $(TOP_L2_ARGS)

TOP_TESTS += top_random
top_random_TOP := tb_top
top_random_FILES := $(TOP_TB_FILES)
top_random_DEFINES :=
top_random_BUILD := top_tb
top_random_PLUSARGS := +test=random +seed=11 $(TOP_AGENT_ARGS)

TOP_TESTS += top_alias
top_alias_TOP := tb_top
top_alias_FILES := $(TOP_TB_FILES)
top_alias_DEFINES :=
top_alias_BUILD := top_tb
top_alias_PLUSARGS := +test=alias +seed=12 $(TOP_AGENT_ARGS)

TOP_TESTS += top_stream
top_stream_TOP := tb_top
top_stream_FILES := $(TOP_TB_FILES)
top_stream_DEFINES :=
top_stream_BUILD := top_tb
top_stream_PLUSARGS := +test=stream +seed=13 $(TOP_L2_ARGS)

TOP_TESTS += top_stream_random
top_stream_random_TOP := tb_top
top_stream_random_FILES := $(TOP_TB_FILES)
top_stream_random_DEFINES :=
top_stream_random_BUILD := top_tb
top_stream_random_PLUSARGS := +test=stream_random +seed=14 $(TOP_L2_ARGS)

TOP_TESTS += top_load_to_use
top_load_to_use_TOP := tb_top
top_load_to_use_FILES := $(TOP_TB_FILES)
top_load_to_use_DEFINES :=
top_load_to_use_BUILD := top_tb
top_load_to_use_PLUSARGS := +test=load_to_use $(TOP_L2_ARGS)

TOP_TESTS += top_reset_mid
top_reset_mid_TOP := tb_top
top_reset_mid_FILES := $(TOP_TB_FILES)
top_reset_mid_DEFINES :=
top_reset_mid_BUILD := top_tb
top_reset_mid_PLUSARGS := +test=reset_mid +seed=15 $(TOP_AGENT_ARGS)

TOP_TESTS += top_backpressure
top_backpressure_TOP := tb_top
top_backpressure_FILES := $(TOP_TB_FILES)
top_backpressure_DEFINES :=
top_backpressure_BUILD := top_tb
top_backpressure_PLUSARGS := +test=backpressure +seed=16 $(TOP_AGENT_ARGS) \
  +l2_creq_ready_pct=30 +l2_cwb_ready_pct=30 +l2_snoop_send_pct=30 +walk_ready_pct=30

TOP_TESTS += top_fwd_hole
top_fwd_hole_TOP := tb_top
top_fwd_hole_FILES := $(TOP_TB_FILES)
top_fwd_hole_DEFINES :=
top_fwd_hole_BUILD := top_tb
top_fwd_hole_PLUSARGS := +test=fwd_hole +seed=17 $(TOP_L2_ARGS)

TOP_TESTS += top_cross_store
top_cross_store_TOP := tb_top
top_cross_store_FILES := $(TOP_TB_FILES)
top_cross_store_DEFINES :=
top_cross_store_BUILD := top_tb
top_cross_store_PLUSARGS := +test=cross_store +seed=18 $(TOP_L2_ARGS)

TOP_TESTS += top_replay_rollback
top_replay_rollback_TOP := tb_top
top_replay_rollback_FILES := $(TOP_TB_FILES)
top_replay_rollback_DEFINES :=
top_replay_rollback_BUILD := top_tb
top_replay_rollback_PLUSARGS := +test=replay_rollback +seed=19 $(TOP_AGENT_ARGS)

TOP_TESTS += top_double_rollback
top_double_rollback_TOP := tb_top
top_double_rollback_FILES := $(TOP_TB_FILES)
top_double_rollback_DEFINES :=
top_double_rollback_BUILD := top_tb
top_double_rollback_PLUSARGS := +test=double_rollback +seed=20 $(TOP_L2_ARGS)

TOP_TESTS += top_ssn_wrap
top_ssn_wrap_TOP := tb_top
top_ssn_wrap_FILES := $(TOP_TB_FILES)
top_ssn_wrap_DEFINES := +define+BSK_SSN_W=10
top_ssn_wrap_BUILD := top_tb_ssn10
top_ssn_wrap_PLUSARGS := +test=ssn_wrap +seed=21 $(TOP_L2_ARGS)
