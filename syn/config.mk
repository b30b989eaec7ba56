# OpenROAD-flow-scripts settings for twig_seq on sky130hd (make -f $FLOW_HOME/Makefile DESIGN_CONFIG=...).
export DESIGN_NAME = twig_seq
export PLATFORM = sky130hd
export REPO_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
export VERILOG_FILES = $(addprefix $(REPO_ROOT)/,$(shell cat $(REPO_ROOT)/rtl/twig_seq.f))
export SDC_FILE = $(REPO_ROOT)/syn/twig_seq.sdc
export SYNTH_HDL_FRONTEND = slang
# Without -noabc the flow maps adders to slow ripple chains.
export SYNTH_ARGS = -noabc
export CORE_UTILIZATION = 40
export CORNERS = slow fast
# Hold is repaired at both corners against the minimum I/O delays of the SDC, with a small overfix
# for the extraction after detailed routing.
export HOLD_SLACK_MARGIN = 0.05
# The sky130hd cell library's corner files, from the kit installed under PDK_ROOT.
HD_LIB_DIR := $(firstword $(wildcard $(PDK_ROOT)/*/libs.ref/sky130_fd_sc_hd/lib))
export SLOW_LIB_FILES = $(HD_LIB_DIR)/sky130_fd_sc_hd__ss_100C_1v60.lib
export FAST_LIB_FILES = $(HD_LIB_DIR)/sky130_fd_sc_hd__ff_n40C_1v95.lib
