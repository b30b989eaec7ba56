# twig-seq build: lint, test and elab (see README). Run from the repository root.
SHELL := /bin/bash
BUILD ?= build
VERILATOR ?= verilator
YOSYS ?= yosys
SLANG ?= slang
VERIBLE_FORMAT ?= verible-verilog-format
PYTHON3 ?= python3
VENV := $(BUILD)/venv
PYTHON := $(VENV)/bin/python

UNITS := walker tree_bank validator cmd_rx res_tx lin_chk
TBS := $(UNITS) top
RTL_FILES := $(shell cat rtl/twig_seq.f)
CHK_FILES := $(shell cat tb/chk/chk.f)
SV_SOURCES := $(shell find rtl tb -name '*.sv' | sort)

# Random initial state: every flop and undriven variable starts from a seeded random value.
# A bench's test program becomes one C++ coroutine; unrolling its loops less and compiling it
# without optimisation keeps the C++ build to seconds, and the benches run fast enough at -O0.
VFLAGS_SIM := --binary --timing --assert --x-initial unique --x-assign unique \
	-Wno-fatal -Wno-lint -Wno-style -Wno-TIMESCALEMOD --build-jobs 4 --unroll-count 4 \
	-MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"
VFLAGS_LINT := --lint-only -Wall

tb_dir = $(if $(filter top,$(1)),tb/top,tb/unit/$(1))
tb_top = tb_$(if $(filter top,$(1)),twig_seq,$(1))

.PHONY: all lint test elab venv cases test_model pnr pnr_report gatesim gatesim_rtl clean $(addprefix test_,$(TBS)) $(addprefix build_,$(TBS))

all: lint test elab

venv: $(VENV)/.stamp
$(VENV)/.stamp: model/requirements.txt
	$(PYTHON3) -m venv $(VENV)
	$(VENV)/bin/pip install --quiet -r model/requirements.txt
	touch $@

# ---------------------------------------------------------------- lint
lint:
	$(VERILATOR) $(VFLAGS_LINT) -f rtl/twig_seq.f --top-module twig_seq
	$(SLANG) --quiet -Werror -f rtl/twig_seq.f --top twig_seq
	$(VERIBLE_FORMAT) --inplace --verify $(SV_SOURCES)

# ---------------------------------------------------------------- elab
# Yosys reads the whole design through slang; check -assert fails on undriven and multiply
# driven nets and on combinational loops, and the select fails on any latch.
elab:
	mkdir -p $(BUILD)
	TMPDIR=/tmp $(YOSYS) -q -l $(BUILD)/elab.log -p "read_slang -f rtl/twig_seq.f --top twig_seq; \
	  hierarchy -check -top twig_seq; proc; flatten; opt_clean; check -assert; \
	  select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr; stat"
	@echo "elab: no latch, loop, undriven or multiply driven net"

# ---------------------------------------------------------------- test
# A unit bench's files.f lists everything it compiles (package, interfaces, unit, checkers,
# bench); the top bench compiles the whole design, all checkers and its own files.
tb_flist = $(if $(filter top,$(1)),-f rtl/twig_seq.f -f tb/chk/chk.f) -f $(call tb_dir,$(1))/files.f
tb_deps = $(if $(filter top,$(1)),$(RTL_FILES) $(CHK_FILES) rtl/twig_seq.f tb/chk/chk.f)

define TB_RULES
$(BUILD)/$(1)/obj/sim: $(call tb_deps,$(1)) $(call tb_dir,$(1))/files.f \
		$$(shell cat $(call tb_dir,$(1))/files.f 2>/dev/null)
	mkdir -p $(BUILD)/$(1)
	$(VERILATOR) $(VFLAGS_SIM) $(call tb_flist,$(1)) \
	  --top-module $(call tb_top,$(1)) --Mdir $(BUILD)/$(1)/obj -o sim >$(BUILD)/$(1).build.log 2>&1 \
	  || { tail -40 $(BUILD)/$(1).build.log; exit 1; }

build_$(1): $(BUILD)/$(1)/obj/sim

test_$(1): $(BUILD)/$(1)/obj/sim $(if $(filter top,$(1)),cases)
	bash tb/run_tests.sh $(BUILD)/$(1)/obj/sim $(call tb_dir,$(1))/tests.txt $(BUILD)/$(1)/logs \
	  $(BUILD)/results.txt $(BUILD)
endef
$(foreach t,$(TBS),$(eval $(call TB_RULES,$(t))))

cases: venv
	$(PYTHON) -m model.gen_cases $(BUILD)/cases

test_model: venv
	$(PYTHON) -m pytest -q model/tests >$(BUILD)/pytest.log 2>&1; rc=$$?; tail -3 $(BUILD)/pytest.log; \
	  if [ $$rc -eq 0 ]; then echo "PASS model/pytest" >>$(BUILD)/results.txt; \
	  else echo "FAIL model/pytest" >>$(BUILD)/results.txt; fi

# Every test bench runs even if an earlier one fails; the summary line decides.
test:
	mkdir -p $(BUILD) $(addprefix $(BUILD)/,$(TBS))
	rm -f $(BUILD)/results.txt
	$(MAKE) -k -j4 test_model $(addprefix test_,$(TBS)) || true
	@test -s $(BUILD)/results.txt || { echo "test: no results"; exit 1; }
	@pass=$$(grep -c '^PASS ' $(BUILD)/results.txt); fail=$$(grep -c '^FAIL ' $(BUILD)/results.txt); \
	  kfail=$$(grep -c '^KNOWN_FAIL ' $(BUILD)/results.txt); \
	  missing=0; for t in model $(TBS); do grep -q " $$t/" $(BUILD)/results.txt \
	    || { echo "test: no results from $$t (build failed?)"; missing=$$((missing+1)); }; done; \
	  echo "$$pass passed, $$((fail+missing)) failed, $$kfail known failing (tests/known_failing.txt)"; \
	  [ $$fail -eq 0 ] && [ $$missing -eq 0 ]

clean:
	rm -rf $(BUILD)

# ---------------------------------------------------------------- pnr (outside CI)
# The stock OpenROAD flow on sky130hd from syn/config.mk; results under $(BUILD)/pnr. The
# report fails the target when a figure misses its sign-off target or cannot be read.
NUM_CORES ?= $(shell nproc)
pnr:
	mkdir -p $(BUILD)/pnr
	TMPDIR=/tmp $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath syn/config.mk) \
	  WORK_HOME=$(abspath $(BUILD))/pnr NUM_CORES=$(NUM_CORES)
	$(MAKE) pnr_report

pnr_report:
	$(PYTHON3) syn/pnr_report.py $(abspath syn/config.mk) $(abspath $(BUILD))/pnr

# ---------------------------------------------------------------- gatesim (outside CI)
# tb/gate/tb_gate.sv in Icarus on the layout run's final netlist with the kit's cell models,
# started from X (no initial values, no preset flops), against vectors the model writes.
# gatesim_rtl runs the same bench on the RTL.
IVERILOG ?= iverilog
VVP ?= vvp
GATE_DIR := $(BUILD)/gate
GATE_NETLIST ?= $(BUILD)/pnr/results/sky130hd/twig_seq/base/6_final.v
HD_VERILOG := $(firstword $(wildcard $(PDK_ROOT)/*/libs.ref/sky130_fd_sc_hd/verilog))
HD_MODELS := $(HD_VERILOG)/primitives.v $(HD_VERILOG)/sky130_fd_sc_hd.v
# The bench connects and checks the sticky fail output once the top level has one.
GATE_DEFINES := $(if $(shell grep -E '^\s*output\s+logic\s+fail\b' rtl/twig_seq.sv),-DTB_HAS_FAIL)

$(GATE_DIR)/vectors.txt: tb/gate/gen_vectors.py $(wildcard model/*.py) $(VENV)/.stamp
	$(PYTHON) tb/gate/gen_vectors.py $@

define GATE_RUN
	$(IVERILOG) -g2012 $(GATE_DEFINES) $(2) -s tb_gate -o $(GATE_DIR)/$(1).vvp \
	  $(3) tb/gate/tb_gate.sv >$(GATE_DIR)/$(1).build.log 2>&1 \
	  || { cat $(GATE_DIR)/$(1).build.log; echo "$(1): Icarus could not build the bench"; exit 1; }
	$(VVP) -n $(GATE_DIR)/$(1).vvp +vectors=$(GATE_DIR)/vectors.txt >$(GATE_DIR)/$(1).log 2>&1; \
	  rc=$$?; tail -5 $(GATE_DIR)/$(1).log; \
	  [ $$rc -eq 0 ] && grep -q '^TEST PASSED' $(GATE_DIR)/$(1).log && ! grep -q '^ERROR' $(GATE_DIR)/$(1).log
endef

gatesim:
	@test -s $(GATE_NETLIST) || { echo "gatesim: no netlist $(GATE_NETLIST) (run make pnr)"; exit 1; }
	@for model in $(HD_MODELS); do test -s $$model || { echo "gatesim: no $$model"; exit 1; }; done
	$(MAKE) $(GATE_DIR)/vectors.txt
	$(call GATE_RUN,gatesim,-DFUNCTIONAL -DUNIT_DELAY='#1',$(HD_MODELS) $(GATE_NETLIST))

gatesim_rtl: $(GATE_DIR)/vectors.txt
	$(call GATE_RUN,gatesim_rtl,,$(RTL_FILES))
