# OpenROAD-flow-scripts settings for lin_solve on sky130hd (make -f $FLOW_HOME/Makefile DESIGN_CONFIG=...):
# the defaults for the layout (ls_pnr); LS_WIDEST=1 for the widest set, timed after floorplan (ls_syn).
export DESIGN_NAME = lin_solve
export DESIGN_NICKNAME = lin_solve
export PLATFORM = sky130hd
export REPO_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
export VERILOG_FILES = $(addprefix $(REPO_ROOT)/,$(shell cat $(REPO_ROOT)/rtl/lin_solve/lin_solve.f))
# The widest parameter set: the one-cycle reduce-and-insert of ls_elim at N = 16 is the path to time.
ifeq ($(LS_WIDEST),1)
export VERILOG_TOP_PARAMS = N 16 M 8 L 8 T_MAX 32
endif
export SDC_FILE = $(REPO_ROOT)/syn/lin_solve/lin_solve.sdc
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
