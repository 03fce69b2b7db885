# Top-level tests of bsk_lsu
# Every test runs one shared testbench binary and picks its program with +test.

TOP_TB_FILES := -f rtl/bsk_lsu.f $(wildcard dv/assert/*_sva.sv) \
  dv/tb/bsk_mem_pkg.sv dv/tb/bsk_tb_pkg.sv dv/tb/ref/bsk_vm_pkg.sv dv/tb/ref/bsk_ref_pkg.sv \
  dv/tb/core/bsk_core_pkg.sv dv/tb/core/bsk_core_if.sv \
  dv/tb/core/bsk_mode_pkg.sv dv/tb/ref/bsk_mode_ref_pkg.sv \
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
top_stream_PLUSARGS := +test=stream +seed=13 +ops=9000 $(TOP_L2_ARGS)

TOP_TESTS += top_stream_random
top_stream_random_TOP := tb_top
top_stream_random_FILES := $(TOP_TB_FILES)
top_stream_random_DEFINES :=
top_stream_random_BUILD := top_tb
top_stream_random_PLUSARGS := +test=stream_random +seed=14 +ops=9000 $(TOP_L2_ARGS)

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

TOP_TESTS += top_vm_sv39
top_vm_sv39_TOP := tb_top
top_vm_sv39_FILES := $(TOP_TB_FILES)
top_vm_sv39_DEFINES :=
top_vm_sv39_BUILD := top_tb
top_vm_sv39_PLUSARGS := +test=vm_sv39 +seed=40 $(TOP_AGENT_ARGS)

TOP_TESTS += top_vm_sv48
top_vm_sv48_TOP := tb_top
top_vm_sv48_FILES := $(TOP_TB_FILES)
top_vm_sv48_DEFINES :=
top_vm_sv48_BUILD := top_tb
top_vm_sv48_PLUSARGS := +test=vm_sv48 +seed=41 $(TOP_AGENT_ARGS)

TOP_TESTS += top_vm_faults
top_vm_faults_TOP := tb_top
top_vm_faults_FILES := $(TOP_TB_FILES)
top_vm_faults_DEFINES :=
top_vm_faults_BUILD := top_tb
top_vm_faults_PLUSARGS := +test=vm_faults +seed=42 $(TOP_L2_ARGS) +walk_ready_pct=50

TOP_TESTS += top_fence
top_fence_TOP := tb_top
top_fence_FILES := $(TOP_TB_FILES)
top_fence_DEFINES :=
top_fence_BUILD := top_tb
top_fence_PLUSARGS := +test=fence +seed=43 $(TOP_AGENT_ARGS)

TOP_TESTS += top_csr_regs
top_csr_regs_TOP := tb_top
top_csr_regs_FILES := $(TOP_TB_FILES)
top_csr_regs_DEFINES :=
top_csr_regs_BUILD := top_tb
top_csr_regs_PLUSARGS := +test=csr_regs $(TOP_L2_ARGS)

TOP_TESTS += top_mshr_full
top_mshr_full_TOP := tb_top
top_mshr_full_FILES := $(TOP_TB_FILES)
top_mshr_full_DEFINES :=
top_mshr_full_BUILD := top_tb
top_mshr_full_PLUSARGS := +test=mshr_full +seed=44 $(TOP_L2_ARGS)

TOP_TESTS += top_wbb_full
top_wbb_full_TOP := tb_top
top_wbb_full_FILES := $(TOP_TB_FILES)
top_wbb_full_DEFINES :=
top_wbb_full_BUILD := top_tb
top_wbb_full_PLUSARGS := +test=wbb_full +seed=45 $(TOP_L2_ARGS)

TOP_TESTS += top_drain_race
top_drain_race_TOP := tb_top
top_drain_race_FILES := $(TOP_TB_FILES)
top_drain_race_DEFINES :=
top_drain_race_BUILD := top_tb
top_drain_race_PLUSARGS := +test=drain_race +seed=46 $(TOP_L2_ARGS)

TOP_TESTS += top_replay_snoop
top_replay_snoop_TOP := tb_top
top_replay_snoop_FILES := $(TOP_TB_FILES)
top_replay_snoop_DEFINES :=
top_replay_snoop_BUILD := top_tb
top_replay_snoop_PLUSARGS := +test=replay_snoop +seed=47 $(TOP_L2_ARGS)

TOP_TESTS += top_bus_error
top_bus_error_TOP := tb_top
top_bus_error_FILES := $(TOP_TB_FILES)
top_bus_error_DEFINES :=
top_bus_error_BUILD := top_tb
top_bus_error_PLUSARGS := +test=bus_error +seed=48 $(TOP_AGENT_ARGS)

TOP_TESTS += top_reset_busy
top_reset_busy_TOP := tb_top
top_reset_busy_FILES := $(TOP_TB_FILES)
top_reset_busy_DEFINES :=
top_reset_busy_BUILD := top_tb
top_reset_busy_PLUSARGS := +test=reset_busy +seed=49 $(TOP_L2_ARGS)

TOP_TESTS += top_s1_cross
top_s1_cross_TOP := tb_top
top_s1_cross_FILES := $(TOP_TB_FILES)
top_s1_cross_DEFINES :=
top_s1_cross_BUILD := top_tb
top_s1_cross_PLUSARGS := +test=s1_cross $(TOP_L2_ARGS)

# Modes, reconfiguration and counters
TOP_TESTS += top_mode_random
top_mode_random_TOP := tb_top
top_mode_random_FILES := $(TOP_TB_FILES)
top_mode_random_DEFINES :=
top_mode_random_BUILD := top_tb
top_mode_random_PLUSARGS := +test=mode_random +seed=60 $(TOP_AGENT_ARGS)

TOP_TESTS += top_dsc_off_random
top_dsc_off_random_TOP := tb_top
top_dsc_off_random_FILES := $(TOP_TB_FILES)
top_dsc_off_random_DEFINES :=
top_dsc_off_random_BUILD := top_tb
top_dsc_off_random_PLUSARGS := +test=dsc_off_random +seed=61 +no_split_timing $(TOP_AGENT_ARGS)

# The same program with the SPLIT request timing checked
TOP_TESTS += top_dsc_off_timing
top_dsc_off_timing_TOP := tb_top
top_dsc_off_timing_FILES := $(TOP_TB_FILES)
top_dsc_off_timing_DEFINES :=
top_dsc_off_timing_BUILD := top_tb
top_dsc_off_timing_PLUSARGS := +test=dsc_off_random +seed=61 $(TOP_AGENT_ARGS)

TOP_TESTS += top_split
top_split_TOP := tb_top
top_split_FILES := $(TOP_TB_FILES)
top_split_DEFINES :=
top_split_BUILD := top_tb
top_split_PLUSARGS := +test=split +seed=62 $(TOP_L2_ARGS)

TOP_TESTS += top_ssbf_resize_replay
top_ssbf_resize_replay_TOP := tb_top
top_ssbf_resize_replay_FILES := $(TOP_TB_FILES)
top_ssbf_resize_replay_DEFINES :=
top_ssbf_resize_replay_BUILD := top_tb
top_ssbf_resize_replay_PLUSARGS := +test=ssbf_resize_replay +seed=63 $(TOP_AGENT_ARGS)

TOP_TESTS += top_way_disable_replay
top_way_disable_replay_TOP := tb_top
top_way_disable_replay_FILES := $(TOP_TB_FILES)
top_way_disable_replay_DEFINES :=
top_way_disable_replay_BUILD := top_tb
top_way_disable_replay_PLUSARGS := +test=way_disable_replay +seed=64 $(TOP_AGENT_ARGS)

TOP_TESTS += top_way_dirty
top_way_dirty_TOP := tb_top
top_way_dirty_FILES := $(TOP_TB_FILES)
top_way_dirty_DEFINES :=
top_way_dirty_BUILD := top_tb
top_way_dirty_PLUSARGS := +test=way_dirty +seed=65 $(TOP_L2_ARGS)

TOP_TESTS += top_mshr_cap
top_mshr_cap_TOP := tb_top
top_mshr_cap_FILES := $(TOP_TB_FILES)
top_mshr_cap_DEFINES :=
top_mshr_cap_BUILD := top_tb
top_mshr_cap_PLUSARGS := +test=mshr_cap +seed=66 $(TOP_L2_ARGS) +l2_creq_ready_pct=100

TOP_TESTS += top_mode_latency
top_mode_latency_TOP := tb_top
top_mode_latency_FILES := $(TOP_TB_FILES)
top_mode_latency_DEFINES :=
top_mode_latency_BUILD := top_tb
top_mode_latency_PLUSARGS := +test=mode_latency +seed=67 $(TOP_L2_ARGS)

TOP_TESTS += top_counters
top_counters_TOP := tb_top
top_counters_FILES := $(TOP_TB_FILES)
top_counters_DEFINES :=
top_counters_BUILD := top_tb
top_counters_PLUSARGS := +test=counters +seed=68 $(TOP_AGENT_ARGS)

TOP_TESTS += top_way_resv
top_way_resv_TOP := tb_top
top_way_resv_FILES := $(TOP_TB_FILES)
top_way_resv_DEFINES :=
top_way_resv_BUILD := top_tb
top_way_resv_PLUSARGS := +test=way_resv +seed=69 $(TOP_L2_ARGS)

TOP_TESTS += top_way_overlap
top_way_overlap_TOP := tb_top
top_way_overlap_FILES := $(TOP_TB_FILES)
top_way_overlap_DEFINES :=
top_way_overlap_BUILD := top_tb
top_way_overlap_PLUSARGS := +test=way_overlap +seed=70 $(TOP_L2_ARGS)

TOP_TESTS += top_ssbd_miss
top_ssbd_miss_TOP := tb_top
top_ssbd_miss_FILES := $(TOP_TB_FILES)
top_ssbd_miss_DEFINES :=
top_ssbd_miss_BUILD := top_tb
top_ssbd_miss_PLUSARGS := +test=ssbd_miss +seed=71 $(TOP_L2_ARGS)

# Atomics, ordering and uncached loads
# The SFENCE.VMA test serves every walk late, so that a walk is in flight when
# the flush lands.
TOP_ATOMIC_TESTS := top_atomic_random top_sc_stolen top_lrsc_contend top_amo_snoop top_uc_irq \
  top_uc_error top_sfence_walk top_amo_miss_sbfull top_amo_fwd top_uc_rollback top_amo_error
TOP_TESTS += $(TOP_ATOMIC_TESTS)
$(foreach test,$(TOP_ATOMIC_TESTS),$(eval $(test)_TOP := tb_top))
$(foreach test,$(TOP_ATOMIC_TESTS),$(eval $(test)_FILES := $(TOP_TB_FILES)))
$(foreach test,$(TOP_ATOMIC_TESTS),$(eval $(test)_DEFINES :=))
$(foreach test,$(TOP_ATOMIC_TESTS),$(eval $(test)_BUILD := top_tb))
top_atomic_random_PLUSARGS := +test=atomic_random +seed=60 $(TOP_AGENT_ARGS)
top_sc_stolen_PLUSARGS := +test=sc_stolen +seed=61 $(TOP_L2_ARGS)
top_lrsc_contend_PLUSARGS := +test=lrsc_contend +seed=62 $(TOP_L2_ARGS)
top_amo_snoop_PLUSARGS := +test=amo_snoop +seed=63 $(TOP_L2_ARGS)
top_uc_irq_PLUSARGS := +test=uc_irq +seed=64 $(TOP_L2_ARGS)
top_uc_error_PLUSARGS := +test=uc_error +seed=65 $(TOP_L2_ARGS)
top_sfence_walk_PLUSARGS := +test=sfence_walk +seed=66 $(TOP_L2_ARGS)
top_amo_miss_sbfull_PLUSARGS := +test=amo_miss_sbfull +seed=67 $(TOP_L2_ARGS)
top_amo_fwd_PLUSARGS := +test=amo_fwd +seed=68 $(TOP_L2_ARGS)
top_uc_rollback_PLUSARGS := +test=uc_rollback +seed=69 $(TOP_L2_ARGS)
top_amo_error_PLUSARGS := +test=amo_error +seed=70 $(TOP_L2_ARGS)

# Spike reference programs
# Each program is built and run on Spike before its test, and the core model
# replays the commit trace. Other agents only read, so that memory holds what
# Spike saw.
TOP_SPIKE_ARGS := $(TOP_L2_ARGS) +l2_agent_permille=5 +l2_agent_write_pct=0 +max_cycles=400000

top_spike_widths_SOURCE := widths.S
top_spike_widths_SEED := 60
top_spike_copy_SOURCE := copy.c
top_spike_copy_SEED := 61
top_spike_list_SOURCE := list.c
top_spike_list_SEED := 62
top_spike_recursion_SOURCE := recursion.c
top_spike_recursion_SEED := 63
top_spike_alias16_SOURCE := alias.c -DGRANULES=16 -DSEED=0x16
top_spike_alias16_SEED := 64
top_spike_alias32_SOURCE := alias.c -DGRANULES=32 -DSEED=0x3203
top_spike_alias32_SEED := 65
top_spike_alias64_SOURCE := alias.c -DGRANULES=64 -DSEED=0x64c7
top_spike_alias64_SEED := 66
top_spike_amo_SOURCE := amo.c
top_spike_amo_SEED := 67
top_spike_lrsc_SOURCE := lrsc.c
top_spike_lrsc_SEED := 68
top_spike_fence_SOURCE := fence.c
top_spike_fence_SEED := 69

define spike_test
TOP_TESTS += top_spike_$(1)
top_spike_$(1)_TOP := tb_top
top_spike_$(1)_FILES := $$(TOP_TB_FILES)
top_spike_$(1)_DEFINES :=
top_spike_$(1)_BUILD := top_tb
top_spike_$(1)_PLUSARGS := +test=spike +seed=$$(top_spike_$(1)_SEED) \
  +spike=build/spike/top_spike_$(1) $(2) $$(TOP_SPIKE_ARGS)
.PHONY: spike-$(1)
run-top_spike_$(1): spike-$(1)
spike-$(1):
	@scripts/spike_trace.sh top_spike_$(1) $$(top_spike_$(1)_SOURCE)
endef
$(eval $(call spike_test,widths,))
$(eval $(call spike_test,copy,))
$(eval $(call spike_test,list,))
$(eval $(call spike_test,recursion,))
$(eval $(call spike_test,alias16,+spike_measure))
$(eval $(call spike_test,alias32,+spike_measure))
$(eval $(call spike_test,alias64,+spike_measure))
$(eval $(call spike_test,amo,))
$(eval $(call spike_test,lrsc,))
$(eval $(call spike_test,fence,))

# Drain and fill throughput
TOP_TESTS += top_stream_store
top_stream_store_TOP := tb_top
top_stream_store_FILES := $(TOP_TB_FILES)
top_stream_store_DEFINES :=
top_stream_store_BUILD := top_tb
top_stream_store_PLUSARGS := +test=stream_store +seed=61 +ops=6000 $(TOP_L2_ARGS)

# 480 loads open 480 lines, which fit the L1 without an eviction. A short L2
# latency keeps the response channel busy.
TOP_TESTS += top_miss_stream
top_miss_stream_TOP := tb_top
top_miss_stream_FILES := $(TOP_TB_FILES)
top_miss_stream_DEFINES :=
top_miss_stream_BUILD := top_tb
top_miss_stream_PLUSARGS := +test=miss_stream +seed=62 +ops=640 $(TOP_L2_ARGS) \
  +l2_lat_min=20 +l2_lat_short=24 +l2_lat_long_pct=0

# Random traffic with only way 0 enabled before the first operation, and way
# masks that change under traffic
TOP_TESTS += top_way_random
top_way_random_TOP := tb_top
top_way_random_FILES := $(TOP_TB_FILES)
top_way_random_DEFINES :=
top_way_random_BUILD := top_tb
top_way_random_PLUSARGS := +test=mode_random +seed=1 +mode_first=200100 $(TOP_AGENT_ARGS)
