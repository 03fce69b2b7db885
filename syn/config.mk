# Bushshrike-LSU on ASAP7

BSK_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
BSK_FILE_LIST := $(BSK_ROOT)/rtl/bsk_lsu_asap7.f

export PLATFORM = asap7
export DESIGN_NAME = bsk_lsu
export DESIGN_NICKNAME = bsk_lsu

# Sources from the ASAP7 file list
export VERILOG_FILES = $(addprefix $(BSK_ROOT)/,$(filter-out +incdir+%,$(shell cat $(BSK_FILE_LIST))))
export VERILOG_INCLUDE_DIRS = $(BSK_ROOT)/rtl
export SDC_FILE = $(BSK_ROOT)/syn/constraint.sdc

# Front end
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc

# Slow corner, with the fast corner kept for layout
export CORNER = WC
export CORNERS = WC BC

# RAM macros behind the bsk_ram_* wrappers
BSK_MACROS = fakeram_256x64 fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach macro,$(BSK_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(BSK_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# The macros ship no GDS, and the stock adder map is left out
export GDS_ALLOW_EMPTY = fake.*
export ADDER_MAP_FILE :=

# Floorplan for layout
export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.55
export MACRO_PLACE_HALO = 2 2

# Leave the ports unbuffered
# A unit is laid out alone, so a buffer at each port would charge the drive of
# the wires between units to the unit on each side, and a short feedthrough
# would lose its budget to two of them. The wire margin of the unit budget
# covers those wires.
export DONT_BUFFER_PORTS = 1

# Per-unit layout settings and sign-off figures, read only by make pnr
ifneq ($(BSK_PNR_UNIT),)
export POST_FINAL_REPORT_TCL = $(BSK_ROOT)/syn/pnr/signoff.tcl
include $(BSK_ROOT)/syn/pnr/$(BSK_PNR_UNIT).mk
endif
