# Top-level tests of bsk_lsu
# Every row of dv/top/tests.txt is one test. Tests of one build share a
# Verilator binary and pick their program with +test.

TOP_TB_FILES := -f rtl/bsk_lsu.f $(wildcard dv/assert/*.sv) $(wildcard dv/formal/*/*_sva.sv) \
  dv/tb/bsk_mem_pkg.sv dv/tb/bsk_tb_pkg.sv dv/tb/ref/bsk_vm_pkg.sv dv/tb/ref/bsk_ref_pkg.sv \
  dv/tb/core/bsk_core_pkg.sv dv/tb/core/bsk_core_if.sv \
  dv/tb/core/bsk_mode_pkg.sv dv/tb/ref/bsk_mode_ref_pkg.sv \
  dv/tb/l2/bsk_l2_model.sv dv/tb/walker/bsk_walker_model.sv dv/tb/tb_top.sv
TOP_TABLE := dv/top/tests.txt

# Builds
top_tb_BUILD_FILES := $(TOP_TB_FILES)
top_tb_BUILD_DEFINES :=
top_tb_ssn10_BUILD_FILES := $(TOP_TB_FILES)
top_tb_ssn10_BUILD_DEFINES := +define+BSK_SSN_W=10

# Arguments shared by rows
# The L2 model's uncached range follows the PMA table. Spike tests let other
# agents only read, so that memory holds what Spike saw.
TOP_L2_ARGS := +l2_unc_base=0 +l2_unc_size=10000000
TOP_AGENT_ARGS := $(TOP_L2_ARGS) +l2_agent_permille=5
# The withhold rows add other agents, so that snoops meet the traffic
TOP_WITHHOLD_ARGS := $(TOP_L2_ARGS) +l2_agent_permille=20 +l2_withhold
# The crowded-set tests add busy other agents and stall every cluster channel
TOP_ORDER_RANDOM_ARGS := $(TOP_L2_ARGS) +l2_agent_permille=15 +l2_fill_snoop_pct=20 \
  +l2_creq_ready_pct=60 +l2_cwb_ready_pct=50 +l2_snoop_send_pct=60
TOP_SPIKE_ARGS := $(TOP_L2_ARGS) +l2_agent_permille=5 +l2_agent_write_pct=0 +max_cycles=400000

# Spike program sources
top_spike_widths_SOURCE := widths.S
top_spike_copy_SOURCE := copy.c
top_spike_list_SOURCE := list.c
top_spike_recursion_SOURCE := recursion.c
top_spike_alias16_SOURCE := alias.c -DGRANULES=16 -DSEED=0x16
top_spike_alias32_SOURCE := alias.c -DGRANULES=32 -DSEED=0x3203
top_spike_alias64_SOURCE := alias.c -DGRANULES=64 -DSEED=0x64c7
top_spike_amo_SOURCE := amo.c
top_spike_lrsc_SOURCE := lrsc.c
top_spike_fence_SOURCE := fence.c

# Generated loop programs, one seed each
top_spike_loop1_SOURCE := loop:0x2a51
top_spike_loop2_SOURCE := loop:0x3c07
top_spike_loop3_SOURCE := loop:0x4e19
top_spike_loop4_SOURCE := loop:0x5b62
top_spike_loop5_SOURCE := loop:0x6d3e
top_spike_loop6_SOURCE := loop:0x7f48
top_spike_loop7_SOURCE := loop:0x8a95
top_spike_loop8_SOURCE := loop:0x9c21

# Read the table
# Each row turns into one call of top_row: name, top, build, arguments.
define top_row
TOP_TESTS += $(1)
$(1)_TOP := $(2)
$(1)_BUILD := $(3)
$(1)_FILES := $$($(3)_BUILD_FILES)
$(1)_DEFINES := $$($(3)_BUILD_DEFINES)
$(1)_PLUSARGS := $(4)$(if $($(1)_SOURCE), +spike=build/spike/$(1))
endef
TOP_TABLE_ROWS := $(shell awk '!/^[[:space:]]*(\#|$$)/ { \
  args = $$0; sub(/^[[:space:]]*[^[:space:]]+[[:space:]]+[^[:space:]]+[[:space:]]+[^[:space:]]+[[:space:]]+/, "", args); \
  gsub(/[[:space:]]+/, "~", args); print $$1 "|" $$2 "|" $$3 "|" args }' $(TOP_TABLE))
$(foreach row,$(TOP_TABLE_ROWS),$(eval $(call top_row,$(word 1,$(subst |, ,$(row))),$(word 2,$(subst |, ,$(row))),$(word 3,$(subst |, ,$(row))),$(subst ~, ,$(word 4,$(subst |, ,$(row)))))))

# Build each Spike program and its trace before its test
define spike_rule
.PHONY: spike-$(1)
run-$(1): spike-$(1)
spike-$(1):
	@scripts/spike_trace.sh $(1) $$($(1)_SOURCE)
endef
$(foreach test,$(TOP_TESTS),$(if $($(test)_SOURCE),$(eval $(call spike_rule,$(test)))))
