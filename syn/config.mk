export DESIGN_NAME ?= vp_top
export DESIGN_NICKNAME = vireo_ptp
export PLATFORM = ihp-sg13g2

export PROJECT_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

# a single unit is read from its own files and the wrappers
ifeq ($(DESIGN_NAME),vp_top)
export VERILOG_FILES = $(addprefix $(PROJECT_DIR)/,$(shell grep -E '^rtl/.*\.v$$' $(PROJECT_DIR)/rtl/vp_default.f))
else
export VERILOG_FILES = $(sort $(wildcard $(PROJECT_DIR)/rtl/lib/*.v) $(wildcard $(PROJECT_DIR)/rtl/$(DESIGN_NAME)*.v))
endif
export VERILOG_INCLUDE_DIRS = $(PROJECT_DIR)/rtl/include
export SDC_FILE = $(PROJECT_DIR)/syn/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
# Map every module on its own. On the flat netlist abc left high-fanout nets
# unbuffered and added about 100,000 single buffers.
export SYNTH_HIERARCHICAL = 1
export CORNERS = slow fast
export HOLD_SLACK_MARGIN = 0.2

export CORE_UTILIZATION = 35
export CORE_MARGIN = 20
export PLACE_DENSITY = 0.60
# The platform's vertical tracks at 0.42 um do not line up with the 0.48 um
# site, so almost every placed cell had its own pin access pattern (1,380 for
# 5,060 cells of vp_osc). Tracks at the LEF pitches line up with the sites and
# rows and leave 81. Free sites between neighbouring cells keep the Metal2
# access of their pins apart.
export MAKE_TRACKS = $(PROJECT_DIR)/syn/tracks.tcl
export CELL_PAD_IN_SITES_GLOBAL_PLACEMENT = 2
export CELL_PAD_IN_SITES_DETAIL_PLACEMENT = 1
export TNS_END_PERCENT = 100
export USE_FILL = 1

# per clock and corner slack, tap and SFD capture figures, size and routing
# state for pnr_report.sh
export POST_FINAL_REPORT_TCL = $(PROJECT_DIR)/syn/pnr_signoff.tcl
