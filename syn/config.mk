# OpenROAD flow configuration of ojv_lsu on ASAP7
#
# make synth and make pnr copy this file, the SDC and the sources into their
# build folder and run the flow there, so every path below is relative to the
# copy. A layout run of make pnr (syn/pnr/RUN.mk) sets OJV_DESIGN, OJV_FILE_LIST
# and OJV_PARAMS and nothing else before it reads this file.

SYNTH_COPY_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))

OJV_DESIGN    ?= ojv_lsu
OJV_FILE_LIST ?= ojv_lsu_syn.f
OJV_PARAMS    ?=

export PLATFORM           = asap7
export DESIGN_NAME        = $(OJV_DESIGN)
export VERILOG_TOP_PARAMS = $(OJV_PARAMS)

# Sources from the synthesis file list
SYNTH_FILE_LIST := $(shell cat $(SYNTH_COPY_DIR)/src/$(OJV_FILE_LIST))

export VERILOG_FILES        = $(addprefix $(SYNTH_COPY_DIR)/src/,$(filter %.v,$(SYNTH_FILE_LIST)))
export VERILOG_INCLUDE_DIRS = $(addprefix $(SYNTH_COPY_DIR)/src/,$(patsubst +incdir+%,%,$(filter +incdir+%,$(SYNTH_FILE_LIST))))
export VERILOG_DEFINES      = $(patsubst +define+%,-D%,$(filter +define+%,$(SYNTH_FILE_LIST)))
export SDC_FILE             = $(SYNTH_COPY_DIR)/constraints.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc

# Register-file macros behind ojv_ram_macro
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef \
                         $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_64x64.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib

# Corners
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY  = fake.*

# No adder map, so adds stay generic logic that ABC can restructure. Mapped
# full and half adder cells are not optimized afterwards and ASAP7 has few
# drive strengths of them.
export ADDER_MAP_FILE :=

# Layout
export CORE_UTILIZATION = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY_LB_ADDON = 0.10

# Timing repair in CTS and global route: hold with the delay buffers, and
# no cap on the number of buffers (hold_repair.tcl)
export PRE_CTS_TCL          = $(SYNTH_COPY_DIR)/hold_repair.tcl
export PRE_GLOBAL_ROUTE_TCL = $(SYNTH_COPY_DIR)/hold_repair.tcl

# Both repairs aim 20 ps past zero slack. They run on estimated parasitics,
# and the routed clock tree and wires moved slack by up to 10 ps of setup
# (agu_coal) and 13 ps of hold (st) after the last repair.
export SETUP_SLACK_MARGIN = 20
export HOLD_SLACK_MARGIN  = 20
