# ojv_rtrk alone, product parameters. Its 15 macros go in two rows at the
# centre of the core (syn/macro_grid.tcl), so that the ring along the die
# edge, where its 2,149 ports sit, stays free for the port buffers and the
# hold buffers of the read data. With the macros on the die edge, where the
# macro placer puts them, detailed placement in CTS could not fit 94 of those
# buffers between the macros (DPL-0036). With the grid, detailed routing
# still stops on nets at the macros' west pins (DRT-0255), probably because
# the grid aligns the macros to the placement rows, not to the pins' tracks.
OJV_DESIGN = ojv_rtrk
include $(dir $(lastword $(MAKEFILE_LIST)))config.mk
export MACRO_PLACEMENT_TCL = $(SYNTH_COPY_DIR)/macro_grid.tcl
export MACRO_GRID_COLUMNS = 8
