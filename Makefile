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

UNITS := walker tree_bank validator cmd_rx res_tx lin_chk period_tmr trace_buf irq_ctl
TBS := $(UNITS) top
RTL_FILES := $(shell cat rtl/twig_seq.f)
CHK_FILES := $(shell cat tb/chk/chk.f)
SV_SOURCES := $(shell find rtl tb formal -name '*.sv' | sort)

# Random initial state: every flop and undriven variable starts from a seeded random value.
# A bench's test program becomes one C++ coroutine; unrolling its loops less and compiling it
# without optimisation keeps the C++ build to seconds, and the benches run fast enough at -O0.
VFLAGS_SIM := --binary --timing --assert --x-initial unique --x-assign unique \
	-Wno-fatal -Wno-lint -Wno-style -Wno-TIMESCALEMOD --build-jobs 4 --unroll-count 4 \
	-MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"
VFLAGS_LINT := --lint-only -Wall
# Coverage builds: line and branch points of the RTL (tb/coverage.vlt turns the benches, models
# and checkers off, and lists every RTL exclusion with its reason) and the benches' cover points.
COV_VLT := tb/coverage.vlt
VFLAGS_COV := --coverage-line --coverage-user

# lin_solve, a companion block with its own file lists and benches, built and tested at two
# parameter sets: the defaults and the widest. Each set has its own folder $(BUILD)/ls_<set>
# with its generated cases; a test's id is ls_<set>_<bench>/<name>.
LS_RTL_FILES := $(shell cat rtl/lin_solve/lin_solve.f)
LS_CHK_FILES := $(shell cat tb/lin_solve/chk/chk.f)
LS_SETS := def big
LS_PARAMS_def := N=8 M=4 L=2 T_MAX=16
LS_PARAMS_big := N=16 M=8 L=8 T_MAX=32
LS_BENCHES := top elim eqgen cmd capture report
LS_IDS := $(foreach s,$(LS_SETS),$(foreach b,$(LS_BENCHES),ls_$(s)_$(b)))
ls_gflags = $(addprefix -G,$(LS_PARAMS_$(1)))
ls_genargs = $(foreach p,$(LS_PARAMS_$(1)),--$(subst =, ,$(p)))
ls_dir = $(if $(filter top,$(1)),tb/lin_solve/top,tb/lin_solve/unit/ls_$(1))
ls_top = $(if $(filter top,$(1)),tb_lin_solve,tb_ls_$(1))
ls_flist = $(if $(filter top,$(1)),-f rtl/lin_solve/lin_solve.f -f tb/lin_solve/chk/chk.f) \
	-f $(call ls_dir,$(1))/files.f
ls_deps = $(if $(filter top,$(1)),$(LS_RTL_FILES) $(LS_CHK_FILES) rtl/lin_solve/lin_solve.f \
	tb/lin_solve/chk/chk.f)

tb_dir = $(if $(filter top,$(1)),tb/top,tb/unit/$(1))
tb_top = tb_$(if $(filter top,$(1)),twig_seq,$(1))

# twig_seq at two further parameter sets; with the defaults they take every parameter to both
# ends of its range (doc/spec.rst, "Parameters"). Each set builds in $(BUILD)/p_<set> with its
# generated cases; a test's id is <set>_<bench>/<name>. A bench gets the set's values of the
# parameters it has (res_tx has none, so its default run covers every set). A test that means
# nothing at a set is listed with its reason in tb/set_skips.txt and reported as skipped.
TS_SETS := narrow wide
TS_PARAMS_narrow := X_W=1 Y_W=1 NODES=2 W_W=1 M=1 L=1 K_MAX=8 TIMEOUT_CYC=2 LABEL_W=1 RUN_W=1
TS_PARAMS_wide := X_W=4 Y_W=4 NODES=32 W_W=8 M=8 L=8 K_MAX=1 TIMEOUT_CYC=65535 LABEL_W=8 RUN_W=8
TS_BENCHES := top walker tree_bank validator cmd_rx lin_chk period_tmr trace_buf
TS_NAMES_top := X_W Y_W NODES W_W M L K_MAX TIMEOUT_CYC LABEL_W RUN_W
TS_NAMES_cmd_rx := X_W Y_W NODES W_W M L K_MAX LABEL_W RUN_W
TS_NAMES_lin_chk := M L K_MAX
TS_NAMES_walker := X_W Y_W NODES W_W LABEL_W RUN_W TIMEOUT_CYC
TS_NAMES_tree_bank := X_W Y_W NODES W_W LABEL_W
TS_NAMES_validator := X_W Y_W NODES W_W LABEL_W
TS_NAMES_period_tmr := RUN_W
TS_NAMES_trace_buf := X_W Y_W NODES W_W LABEL_W RUN_W
TS_IDS := $(foreach s,$(TS_SETS),$(foreach b,$(TS_BENCHES),$(s)_$(b)))
TS_SKIPS := tb/set_skips.txt
# ts_params(set, bench): the set's NAME=value pairs of the bench's parameters.
ts_params = $(foreach p,$(TS_PARAMS_$(1)),$(if $(filter $(firstword $(subst =, ,$(p))),$(TS_NAMES_$(2))),$(p)))
ts_genargs = $(foreach p,$(TS_PARAMS_$(1)),--$(subst =, ,$(p)))

.PHONY: all lint test elab coverage formal mutants venv cases test_model pnr pnr_report gatesim gatesim_rtl clean $(addprefix test_,$(TBS)) \
	$(addprefix build_test_,$(TBS)) $(addprefix cov_,$(TBS)) $(addprefix build_cov_,$(TBS))
.PHONY: $(addprefix test_,$(TS_IDS)) $(addprefix build_,$(TS_IDS)) $(addprefix cases_,$(TS_SETS))
.PHONY: ls_lint ls_elab ls_test ls_syn $(addprefix test_,$(LS_IDS)) $(addprefix build_,$(LS_IDS)) \
	$(addprefix ls_cases_,$(LS_SETS))

all: lint test elab

venv: $(VENV)/.stamp
$(VENV)/.stamp: model/requirements.txt
	$(PYTHON3) -m venv $(VENV)
	$(VENV)/bin/pip install --quiet -r model/requirements.txt
	touch $@

# ---------------------------------------------------------------- lint
lint: ls_lint
	$(VERILATOR) $(VFLAGS_LINT) -f rtl/twig_seq.f --top-module twig_seq
	$(SLANG) --quiet -Werror -f rtl/twig_seq.f --top twig_seq
	$(foreach s,$(TS_SETS),$(VERILATOR) $(VFLAGS_LINT) $(addprefix -G,$(TS_PARAMS_$(s))) \
	  -f rtl/twig_seq.f --top-module twig_seq &&) true
	$(foreach s,$(TS_SETS),$(SLANG) --quiet -Werror $(addprefix -G ,$(TS_PARAMS_$(s))) \
	  -f rtl/twig_seq.f --top twig_seq &&) true
	@mkdir -p $(BUILD)
	@# Verible exits 0 on a file it cannot parse and only prints the syntax error: any message fails.
	$(VERIBLE_FORMAT) --inplace --verify $(SV_SOURCES) 2>$(BUILD)/verible.log; rc=$$?; cat $(BUILD)/verible.log; \
	  [ $$rc -eq 0 ] && ! test -s $(BUILD)/verible.log || { echo "lint: Verible's format check failed or could not parse a file"; exit 1; }

# lin_solve at both parameter sets; Verible above already covers its files.
ls_lint:
	$(foreach s,$(LS_SETS),$(VERILATOR) $(VFLAGS_LINT) $(call ls_gflags,$(s)) \
	  -f rtl/lin_solve/lin_solve.f --top-module lin_solve &&) true
	$(foreach s,$(LS_SETS),$(SLANG) --quiet -Werror $(addprefix -G ,$(LS_PARAMS_$(s))) \
	  -f rtl/lin_solve/lin_solve.f --top lin_solve &&) true

# ---------------------------------------------------------------- elab
# Yosys reads the whole design through slang; check -assert fails on undriven and multiply
# driven nets and on combinational loops, and the select fails on any latch.
elab:
	mkdir -p $(BUILD)
	TMPDIR=/tmp $(YOSYS) -q -l $(BUILD)/elab.log -p "read_slang -f rtl/twig_seq.f --top twig_seq; \
	  hierarchy -check -top twig_seq; proc; flatten; opt_clean; check -assert; \
	  select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr; stat"
	@echo "elab: no latch, loop, undriven or multiply driven net"
	$(foreach s,$(TS_SETS),TMPDIR=/tmp $(YOSYS) -q -l $(BUILD)/elab_$(s).log \
	  -p "read_slang -f rtl/twig_seq.f --top twig_seq $(addprefix -G ,$(TS_PARAMS_$(s))); \
	  hierarchy -check -top twig_seq; proc; flatten; opt_clean; check -assert; \
	  select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr; stat" &&) true
	@echo "elab: twig_seq ($(TS_SETS)): no latch, loop, undriven or multiply driven net"
	$(MAKE) --no-print-directory ls_elab

ls_elab:
	mkdir -p $(BUILD)
	$(foreach s,$(LS_SETS),TMPDIR=/tmp $(YOSYS) -q -l $(BUILD)/ls_elab_$(s).log \
	  -p "read_slang -f rtl/lin_solve/lin_solve.f --top lin_solve $(addprefix -G ,$(LS_PARAMS_$(s))); \
	  hierarchy -check -top lin_solve; proc; flatten; opt_clean; check -assert; \
	  select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr; stat" &&) true
	@echo "elab: lin_solve ($(LS_SETS)): no latch, loop, undriven or multiply driven net"

# ---------------------------------------------------------------- twig_seq_apb
# The APB4 front end of twig_seq (doc/twig_seq_apb.rst) joins lint and elab at its defaults and at
# the twig_seq sets; each set also takes the FIFO depths to the same end of their range 2..64.
APB_FLIST := rtl/twig_seq_apb.f
APB_PARAMS_narrow := $(TS_PARAMS_narrow) CMD_DEPTH=2 RES_DEPTH=2
APB_PARAMS_wide := $(TS_PARAMS_wide) CMD_DEPTH=64 RES_DEPTH=64
# apb_yosys(log, -G flags): the elab script of the other tops, on twig_seq_apb.
apb_yosys = TMPDIR=/tmp $(YOSYS) -q -l $(BUILD)/$(1).log -p "read_slang -f $(APB_FLIST) \
	  --top twig_seq_apb $(2); hierarchy -check -top twig_seq_apb; proc; flatten; opt_clean; \
	  check -assert; select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr; stat"

.PHONY: apb_lint apb_elab
lint: apb_lint
elab: apb_elab

apb_lint:
	$(VERILATOR) $(VFLAGS_LINT) -f $(APB_FLIST) --top-module twig_seq_apb
	$(SLANG) --quiet -Werror -f $(APB_FLIST) --top twig_seq_apb
	$(foreach s,$(TS_SETS),$(VERILATOR) $(VFLAGS_LINT) $(addprefix -G,$(APB_PARAMS_$(s))) \
	  -f $(APB_FLIST) --top-module twig_seq_apb &&) true
	$(foreach s,$(TS_SETS),$(SLANG) --quiet -Werror $(addprefix -G ,$(APB_PARAMS_$(s))) \
	  -f $(APB_FLIST) --top twig_seq_apb &&) true

apb_elab:
	mkdir -p $(BUILD)
	$(call apb_yosys,apb_elab,)
	$(foreach s,$(TS_SETS),$(call apb_yosys,apb_elab_$(s),$(addprefix -G ,$(APB_PARAMS_$(s)))) &&) true
	@echo "elab: twig_seq_apb (defaults $(TS_SETS)): no latch, loop, undriven or multiply driven net"

# ---------------------------------------------------------------- twig_seq_apb bench
# tb/apb at the defaults, at the twig_seq sets with the FIFO depths at the same end of their
# range (APB_PARAMS_* above), and at the defaults with the two depths at opposite ends. Each set
# builds in $(BUILD)/apb_<set> with its vectors from tb/apb/gen_vectors.py; a test's id is
# apb_<set>/<name>. make test runs them all.
APB_SETS := def narrow wide dmin dmax
APB_TB_PARAMS_def :=
APB_TB_PARAMS_narrow := $(APB_PARAMS_narrow)
APB_TB_PARAMS_wide := $(APB_PARAMS_wide)
APB_TB_PARAMS_dmin := CMD_DEPTH=2 RES_DEPTH=64
APB_TB_PARAMS_dmax := CMD_DEPTH=64 RES_DEPTH=2
APB_IDS := $(addprefix apb_,$(APB_SETS))
APB_RTL_FILES := $(RTL_FILES) $(filter %.sv,$(shell cat $(APB_FLIST)))
APB_TB_FILES := $(shell cat tb/apb/files.f)
# err_saturate takes 262,000 cycles; the counts are 16 bits at every set, so it runs at def only.
APB_SAT_SKIP := the 16-bit counts do not depend on the parameters; run at the defaults only
apb_genargs = $(foreach p,$(APB_TB_PARAMS_$(1)),--$(subst =, ,$(p)))

.PHONY: test_apb $(addprefix test_,$(APB_IDS)) $(addprefix build_,$(APB_IDS)) \
	$(addprefix apb_vec_,$(APB_SETS))

define APB_RULES
$(BUILD)/apb_$(1)/obj/sim: $(APB_RTL_FILES) $(APB_FLIST) rtl/twig_seq.f tb/apb/files.f $(APB_TB_FILES)
	mkdir -p $(BUILD)/apb_$(1)
	$(VERILATOR) $(VFLAGS_SIM) $(addprefix -G,$(APB_TB_PARAMS_$(1))) -f $(APB_FLIST) -f tb/apb/files.f \
	  --top-module tb_twig_seq_apb --Mdir $(BUILD)/apb_$(1)/obj -o sim \
	  >$(BUILD)/apb_$(1).build.log 2>&1 || { tail -40 $(BUILD)/apb_$(1).build.log; exit 1; }

build_apb_$(1): $(BUILD)/apb_$(1)/obj/sim

apb_vec_$(1): venv
	$(PYTHON) tb/apb/gen_vectors.py $(BUILD)/apb_$(1)/vec $(call apb_genargs,$(1))

test_apb_$(1): $(BUILD)/apb_$(1)/obj/sim apb_vec_$(1)
	mkdir -p $(BUILD)/apb_$(1)/ids/apb_$(1)
	sed -E '$(if $(filter-out def,$(1)),s/^err_saturate .*/err_saturate skip $(APB_SAT_SKIP)/)' \
	  tb/apb/tests.txt >$(BUILD)/apb_$(1)/ids/apb_$(1)/tests.txt
	bash tb/run_tests.sh $(BUILD)/apb_$(1)/obj/sim $(BUILD)/apb_$(1)/ids/apb_$(1)/tests.txt \
	  $(BUILD)/apb_$(1)/logs $(BUILD)/results.txt $(BUILD)/apb_$(1)
endef
$(foreach s,$(APB_SETS),$(eval $(call APB_RULES,$(s))))

# The APB bench alone, with the summary rule of test.
test_apb:
	mkdir -p $(BUILD)
	rm -f $(BUILD)/results.txt
	$(MAKE) -k -j4 $(addprefix test_,$(APB_IDS)) || true
	@pass=$$(grep -c '^PASS ' $(BUILD)/results.txt 2>/dev/null); fail=$$(grep -c '^FAIL ' $(BUILD)/results.txt 2>/dev/null); \
	  missing=0; for t in $(APB_IDS); do grep -q " $$t/" $(BUILD)/results.txt 2>/dev/null \
	    || { echo "test_apb: no results from $$t (build failed?)"; missing=$$((missing+1)); }; done; \
	  echo "$${pass:-0} passed, $$(( $${fail:-0} + missing )) failed"; \
	  [ "$${fail:-0}" -eq 0 ] && [ $$missing -eq 0 ]

# ---------------------------------------------------------------- test
# A unit bench's files.f lists everything it compiles (package, interfaces, unit, checkers,
# bench); the top bench compiles the whole design, all checkers and its own files.
tb_flist = $(if $(filter top,$(1)),-f rtl/twig_seq.f -f tb/chk/chk.f) -f $(call tb_dir,$(1))/files.f
tb_deps = $(if $(filter top,$(1)),$(RTL_FILES) $(CHK_FILES) rtl/twig_seq.f tb/chk/chk.f)

# TB_RULES(bench, build subfolder, extra Verilator flags, target prefix): one bench's simulator
# and the target that runs its test list. Instanced once for `test` and once for `coverage`.
define TB_RULES
$(BUILD)/$(2)$(1)/obj/sim: $(call tb_deps,$(1)) $(call tb_dir,$(1))/files.f \
		$$(shell cat $(call tb_dir,$(1))/files.f 2>/dev/null) $(if $(2),$(COV_VLT))
	mkdir -p $(BUILD)/$(2)$(1)
	$(VERILATOR) $(VFLAGS_SIM) $(3) $(call tb_flist,$(1)) \
	  --top-module $(call tb_top,$(1)) --Mdir $(BUILD)/$(2)$(1)/obj -o sim \
	  >$(BUILD)/$(2)$(1).build.log 2>&1 || { tail -40 $(BUILD)/$(2)$(1).build.log; exit 1; }

build_$(4)$(1): $(BUILD)/$(2)$(1)/obj/sim

$(4)$(1): $(BUILD)/$(2)$(1)/obj/sim $(if $(filter top,$(1)),cases)
	$(if $(2),mkdir -p $(BUILD)/$(2)dat && COVERAGE_DIR=$(BUILD)/$(2)dat) bash tb/run_tests.sh $(BUILD)/$(2)$(1)/obj/sim \
	  $(call tb_dir,$(1))/tests.txt $(BUILD)/$(2)$(1)/logs $(BUILD)/$(2)results.txt $(BUILD)
endef
$(foreach t,$(TBS),$(eval $(call TB_RULES,$(t),,,test_)))
$(foreach t,$(TBS),$(eval $(call TB_RULES,$(t),cov/,$(COV_VLT) $(VFLAGS_COV),cov_)))

cases: venv
	$(PYTHON) -m model.gen_cases $(BUILD)/cases

# twig_seq benches at the other parameter sets: one build per set and bench, each run from its
# test list with the set's skips marked (tb/run_tests.sh reports them), so the ids name the set.
define TS_RULES
$(BUILD)/p_$(1)/$(2)/obj/sim: $(call tb_deps,$(2)) $(call tb_dir,$(2))/files.f \
		$$(shell cat $(call tb_dir,$(2))/files.f 2>/dev/null)
	mkdir -p $(BUILD)/p_$(1)/$(2)
	$(VERILATOR) $(VFLAGS_SIM) $(addprefix -G,$(call ts_params,$(1),$(2))) $(call tb_flist,$(2)) \
	  --top-module $(call tb_top,$(2)) --Mdir $(BUILD)/p_$(1)/$(2)/obj -o sim \
	  >$(BUILD)/p_$(1)/$(2).build.log 2>&1 || { tail -40 $(BUILD)/p_$(1)/$(2).build.log; exit 1; }

build_$(1)_$(2): $(BUILD)/p_$(1)/$(2)/obj/sim

test_$(1)_$(2): $(BUILD)/p_$(1)/$(2)/obj/sim $(if $(filter top,$(2)),cases_$(1))
	mkdir -p $(BUILD)/p_$(1)/ids/$(1)_$(2)
	awk -v set=$(1) -v bench=$(2) 'FNR == NR { if ($$$$1 == set && $$$$2 == bench) \
	  { name = $$$$3; $$$$1 = $$$$2 = $$$$3 = ""; sub(/^ +/, ""); skip[name] = $$$$0 }; next } \
	  ($$$$1 in skip) { print $$$$1, "skip", skip[$$$$1]; next } { print }' \
	  $(TS_SKIPS) $(call tb_dir,$(2))/tests.txt >$(BUILD)/p_$(1)/ids/$(1)_$(2)/tests.txt
	bash tb/run_tests.sh $(BUILD)/p_$(1)/$(2)/obj/sim $(BUILD)/p_$(1)/ids/$(1)_$(2)/tests.txt \
	  $(BUILD)/p_$(1)/logs/$(2) $(BUILD)/results.txt $(BUILD)/p_$(1)
endef
$(foreach s,$(TS_SETS),$(foreach b,$(TS_BENCHES),$(eval $(call TS_RULES,$(s),$(b)))))

$(addprefix cases_,$(TS_SETS)): cases_%: venv
	$(PYTHON) -m model.gen_cases $(BUILD)/p_$*/cases $(call ts_genargs,$*)

# lin_solve benches: one build per set and bench, each run from a copy of its tests.txt named
# after the set, so the two sets' results stay apart. Every bench takes the set's cases.
define LS_RULES
$(BUILD)/ls_$(1)/$(2)/obj/sim: $(call ls_deps,$(2)) $(call ls_dir,$(2))/files.f \
		$$(shell cat $(call ls_dir,$(2))/files.f 2>/dev/null)
	mkdir -p $(BUILD)/ls_$(1)/$(2)
	$(VERILATOR) $(VFLAGS_SIM) $(call ls_gflags,$(1)) $(call ls_flist,$(2)) \
	  --top-module $(call ls_top,$(2)) --Mdir $(BUILD)/ls_$(1)/$(2)/obj -o sim \
	  >$(BUILD)/ls_$(1)/$(2).build.log 2>&1 || { tail -40 $(BUILD)/ls_$(1)/$(2).build.log; exit 1; }

build_ls_$(1)_$(2): $(BUILD)/ls_$(1)/$(2)/obj/sim

test_ls_$(1)_$(2): $(BUILD)/ls_$(1)/$(2)/obj/sim ls_cases_$(1)
	mkdir -p $(BUILD)/ls_$(1)/ids/ls_$(1)_$(2)
	cp $(call ls_dir,$(2))/tests.txt $(BUILD)/ls_$(1)/ids/ls_$(1)_$(2)/tests.txt
	bash tb/run_tests.sh $(BUILD)/ls_$(1)/$(2)/obj/sim $(BUILD)/ls_$(1)/ids/ls_$(1)_$(2)/tests.txt \
	  $(BUILD)/ls_$(1)/logs/$(2) $(BUILD)/results.txt $(BUILD)/ls_$(1)
endef
$(foreach s,$(LS_SETS),$(foreach b,$(LS_BENCHES),$(eval $(call LS_RULES,$(s),$(b)))))

$(addprefix ls_cases_,$(LS_SETS)): ls_cases_%: venv
	$(PYTHON) -m model.gen_ls_cases $(BUILD)/ls_$*/cases $(call ls_genargs,$*)

# lin_solve's benches alone, with the same summary rule as test.
ls_test:
	mkdir -p $(BUILD)
	rm -f $(BUILD)/results.txt
	$(MAKE) -k -j4 $(addprefix test_,$(LS_IDS)) || true
	@pass=$$(grep -c '^PASS ' $(BUILD)/results.txt 2>/dev/null); fail=$$(grep -c '^FAIL ' $(BUILD)/results.txt 2>/dev/null); \
	  missing=0; for t in $(LS_IDS); do grep -q " $$t/" $(BUILD)/results.txt 2>/dev/null \
	    || { echo "ls_test: no results from $$t (build failed?)"; missing=$$((missing+1)); }; done; \
	  echo "$${pass:-0} passed, $$(( $${fail:-0} + missing )) failed"; \
	  [ "$${fail:-0}" -eq 0 ] && [ $$missing -eq 0 ]

test_model: venv
	$(PYTHON) -m pytest -q model/tests >$(BUILD)/pytest.log 2>&1; rc=$$?; tail -3 $(BUILD)/pytest.log; \
	  if [ $$rc -eq 0 ]; then echo "PASS model/pytest" >>$(BUILD)/results.txt; \
	  else echo "FAIL model/pytest" >>$(BUILD)/results.txt; exit 1; fi

# ---------------------------------------------------------------- soak
# Constrained-random command soak of twig_seq at its defaults against the bench's own reference
# (tb/soak). Its seeds run hundreds of thousands of cycles each, so its C++ is optimised. With
# SOAK_CYCLES set every seed runs that many cycles (longer runs outside CI).
SOAK_CYCLES ?=
.PHONY: test_soak build_test_soak
$(BUILD)/soak/obj/sim: $(RTL_FILES) $(CHK_FILES) rtl/twig_seq.f tb/chk/chk.f tb/soak/files.f \
		$(shell cat tb/soak/files.f)
	mkdir -p $(BUILD)/soak
	$(VERILATOR) $(VFLAGS_SIM) -MAKEFLAGS "OPT_FAST=-O1 OPT_GLOBAL=-O1" -f rtl/twig_seq.f \
	  -f tb/chk/chk.f -f tb/soak/files.f --top-module tb_twig_seq_soak --Mdir $(BUILD)/soak/obj \
	  -o sim >$(BUILD)/soak.build.log 2>&1 || { tail -40 $(BUILD)/soak.build.log; exit 1; }

build_test_soak: $(BUILD)/soak/obj/sim

test_soak: $(BUILD)/soak/obj/sim
	mkdir -p $(BUILD)/soak/ids/soak
	sed -E '$(if $(SOAK_CYCLES),s/\+cycles=[0-9]+/+cycles=$(SOAK_CYCLES)/)' tb/soak/tests.txt \
	  >$(BUILD)/soak/ids/soak/tests.txt
	bash tb/run_tests.sh $(BUILD)/soak/obj/sim $(BUILD)/soak/ids/soak/tests.txt $(BUILD)/soak/logs \
	  $(BUILD)/results.txt $(BUILD)

# ---------------------------------------------------------------- test_wide_long (outside CI)
# The tests tb/set_skips.txt skips at the wide set for CI time (reason "CI time: ..."), on the
# wide builds of test, into $(BUILD)/long_results.txt. Fails if one fails or gives no result.
# Each test may run LONG_TIMEOUT seconds of wall clock, not test's 900; the benches' own cycle
# watchdogs still end a hung test.
LONG_SET := wide
LONG_TIMEOUT ?= 7200
long_names = $(shell awk -v set=$(LONG_SET) '$$1 == set && $$4 " " $$5 == "CI time:" \
	$(if $(1),&& $$2 == "$(1)") {print $(if $(1),$$3,$$2 "/" $$3)}' $(TS_SKIPS))
LONG_BENCHES := $(sort $(foreach t,$(call long_names,),$(firstword $(subst /, ,$(t)))))
LONG_IDS := $(addprefix $(LONG_SET)_,$(LONG_BENCHES))
.PHONY: test_wide_long $(addprefix long_,$(LONG_IDS))

define LONG_RULES
long_$(LONG_SET)_$(1): $(BUILD)/p_$(LONG_SET)/$(1)/obj/sim $(if $(filter top,$(1)),cases_$(LONG_SET))
	mkdir -p $(BUILD)/p_$(LONG_SET)/long_ids/$(LONG_SET)_$(1)
	awk 'FNR == NR { long[$$$$1]; next } ($$$$1 in long)' <(printf '%s\n' $(call long_names,$(1))) \
	  $(call tb_dir,$(1))/tests.txt >$(BUILD)/p_$(LONG_SET)/long_ids/$(LONG_SET)_$(1)/tests.txt
	TEST_TIMEOUT=$(LONG_TIMEOUT) bash tb/run_tests.sh $(BUILD)/p_$(LONG_SET)/$(1)/obj/sim \
	  $(BUILD)/p_$(LONG_SET)/long_ids/$(LONG_SET)_$(1)/tests.txt $(BUILD)/p_$(LONG_SET)/logs/$(1) \
	  $(BUILD)/long_results.txt $(BUILD)/p_$(LONG_SET)
endef
$(foreach b,$(LONG_BENCHES),$(eval $(call LONG_RULES,$(b))))

test_wide_long:
	@test -n "$(LONG_BENCHES)" || { echo "test_wide_long: no CI-time skips in $(TS_SKIPS)"; exit 1; }
	mkdir -p $(BUILD)
	rm -f $(BUILD)/long_results.txt
	$(MAKE) -k -j2 $(addprefix long_,$(LONG_IDS)) || true
	@touch $(BUILD)/long_results.txt; pass=$$(grep -c '^PASS ' $(BUILD)/long_results.txt); \
	  fail=$$(grep -c '^FAIL ' $(BUILD)/long_results.txt); kfail=$$(grep -c '^KNOWN_FAIL ' $(BUILD)/long_results.txt); \
	  missing=0; for t in $(addprefix $(LONG_SET)_,$(call long_names,)); do \
	    grep -qE "^[A-Z_]+ $$t$$" $(BUILD)/long_results.txt \
	    || { echo "test_wide_long: no result from $$t"; missing=$$((missing+1)); }; done; \
	  echo "$$pass passed, $$((fail+missing)) failed, $$kfail known failing (tests/known_failing.txt)"; \
	  [ $$fail -eq 0 ] && [ $$missing -eq 0 ]

# Every test bench runs even if an earlier one fails; the summary line decides.
test:
	mkdir -p $(BUILD) $(addprefix $(BUILD)/,$(TBS))
	rm -f $(BUILD)/results.txt
	$(MAKE) -k -j4 test_model $(addprefix test_,$(TBS)) $(addprefix test_,$(TS_IDS)) \
	  $(addprefix test_,$(LS_IDS)) test_soak $(addprefix test_,$(APB_IDS)) || true
	@test -s $(BUILD)/results.txt || { echo "test: no results"; exit 1; }
	@pass=$$(grep -c '^PASS ' $(BUILD)/results.txt); fail=$$(grep -c '^FAIL ' $(BUILD)/results.txt); \
	  kfail=$$(grep -c '^KNOWN_FAIL ' $(BUILD)/results.txt); skip=$$(grep -c '^SKIP ' $(BUILD)/results.txt); \
	  missing=0; for t in model $(TBS) $(TS_IDS) $(LS_IDS) soak $(APB_IDS); do grep -q " $$t/" $(BUILD)/results.txt \
	    || { echo "test: no results from $$t (build failed?)"; missing=$$((missing+1)); }; done; \
	  echo "$$pass passed, $$((fail+missing)) failed, $$skip skipped (tb/set_skips.txt), $$kfail known failing (tests/known_failing.txt)"; \
	  [ $$fail -eq 0 ] && [ $$missing -eq 0 ]

# ---------------------------------------------------------------- coverage
# Every unit and top-level test again on coverage builds, merged; tb/cov_report.py prints the RTL's
# line and branch figures and the cover points of doc/test_plan.rst, and fails on a miss.
# lin_solve has its own figures: its unit and top benches at the default set rebuilt with coverage
# (tb/lin_solve/coverage.vlt), merged into their own database under $(LS_COV) and checked against
# doc/lin_solve_test_plan.rst. Both reports always run; the target fails if either fails.
LS_COV := $(BUILD)/cov/ls
LS_COV_VLT := tb/lin_solve/coverage.vlt
.PHONY: cov_report_twig_seq cov_report_lin_solve $(addprefix cov_ls_,$(LS_BENCHES))

coverage:
	rm -rf $(BUILD)/cov/dat $(BUILD)/cov/results.txt $(LS_COV)/dat $(LS_COV)/results.txt
	mkdir -p $(BUILD)/cov/dat $(LS_COV)/dat
	$(MAKE) -k -j4 $(addprefix cov_,$(TBS)) $(addprefix cov_ls_,$(LS_BENCHES)) || true
	@fail=0; $(MAKE) --no-print-directory cov_report_twig_seq || fail=1; \
	  $(MAKE) --no-print-directory cov_report_lin_solve || fail=1; [ $$fail -eq 0 ]

cov_report_twig_seq:
	@test -s $(BUILD)/cov/results.txt || { echo "coverage: no results"; exit 1; }
	@if grep '^FAIL ' $(BUILD)/cov/results.txt; then echo "coverage: tests failed"; exit 1; fi
	@missing=0; for t in $(TBS); do grep -q " $$t/" $(BUILD)/cov/results.txt \
	  || { echo "coverage: no results from $$t"; missing=1; }; done; [ $$missing -eq 0 ]
	verilator_coverage --write $(BUILD)/cov/merged.dat $(BUILD)/cov/dat/*.dat
	verilator_coverage --annotate $(BUILD)/cov/annotate $(BUILD)/cov/merged.dat \
	  >$(BUILD)/cov/summary.txt
	$(PYTHON3) tb/cov_report.py $(BUILD)/cov/summary.txt $(BUILD)/cov/merged.dat doc/test_plan.rst \
	  u_twig_seq_cover

cov_report_lin_solve:
	@test -s $(LS_COV)/results.txt || { echo "coverage: lin_solve: no results"; exit 1; }
	@if grep '^FAIL ' $(LS_COV)/results.txt; then echo "coverage: lin_solve: tests failed"; exit 1; fi
	@missing=0; for b in $(LS_BENCHES); do grep -q " ls_def_$$b/" $(LS_COV)/results.txt \
	  || { echo "coverage: lin_solve: no results from $$b"; missing=1; }; done; [ $$missing -eq 0 ]
	verilator_coverage --write $(LS_COV)/merged.dat $(LS_COV)/dat/*.dat
	verilator_coverage --annotate $(LS_COV)/annotate $(LS_COV)/merged.dat >$(LS_COV)/summary.txt
	$(PYTHON3) tb/cov_report.py $(LS_COV)/summary.txt $(LS_COV)/merged.dat \
	  doc/lin_solve_test_plan.rst u_lin_solve_cover lin_solve

# LS_COV_RULES(bench): a lin_solve bench's coverage build at the default set and its test run.
define LS_COV_RULES
$(LS_COV)/$(1)/obj/sim: $(call ls_deps,$(1)) $(call ls_dir,$(1))/files.f \
		$$(shell cat $(call ls_dir,$(1))/files.f 2>/dev/null) $(LS_COV_VLT)
	mkdir -p $(LS_COV)/$(1)
	$(VERILATOR) $(VFLAGS_SIM) $(LS_COV_VLT) $(VFLAGS_COV) $(call ls_gflags,def) \
	  $(call ls_flist,$(1)) --top-module $(call ls_top,$(1)) --Mdir $(LS_COV)/$(1)/obj -o sim \
	  >$(LS_COV)/$(1).build.log 2>&1 || { tail -40 $(LS_COV)/$(1).build.log; exit 1; }

cov_ls_$(1): $(LS_COV)/$(1)/obj/sim ls_cases_def
	mkdir -p $(LS_COV)/dat $(LS_COV)/ids/ls_def_$(1)
	cp $(call ls_dir,$(1))/tests.txt $(LS_COV)/ids/ls_def_$(1)/tests.txt
	COVERAGE_DIR=$(LS_COV)/dat bash tb/run_tests.sh $(LS_COV)/$(1)/obj/sim \
	  $(LS_COV)/ids/ls_def_$(1)/tests.txt $(LS_COV)/logs/$(1) $(LS_COV)/results.txt $(BUILD)/ls_def
endef
$(foreach b,$(LS_BENCHES),$(eval $(call LS_COV_RULES,$(b))))

# ---------------------------------------------------------------- formal
# SymbiYosys proofs, one job per formal/<job>.sby (twig_seq's units and lin_solve's ls_<unit>
# jobs), each unbounded (abc pdr or k-induction). A job passes only on sby's PASS for every one
# of its tasks; FAIL, UNKNOWN, an error or a missing tool fails the target.
FORMAL_JOBS := $(basename $(notdir $(wildcard formal/*.sby)))
formal:
	@test -n "$(FORMAL_JOBS)" || { echo "formal: no jobs"; exit 1; }
	mkdir -p $(BUILD)/formal
	@fail=0; for job in $(FORMAL_JOBS); do \
	  start=$$SECONDS; \
	  TMPDIR=/tmp timeout 1200 sby -f --prefix $(BUILD)/formal/$$job formal/$$job.sby \
	    >$(BUILD)/formal/$$job.log 2>&1; rc=$$?; \
	  if [ $$rc -eq 0 ] && grep -q 'DONE (PASS, rc=0)' $(BUILD)/formal/$$job.log \
	      && ! grep 'DONE (' $(BUILD)/formal/$$job.log | grep -qv 'DONE (PASS, rc=0)'; then \
	    echo "formal: $$job PASS ($$(grep -o 'summary: engine_0 ([^)]*)' $(BUILD)/formal/$$job.log \
	      | sed 's/summary: engine_0 //' | sort -u | paste -sd,)) in $$((SECONDS - start)) s"; \
	  else echo "formal: $$job FAILED (see $(BUILD)/formal/$$job.log)"; fail=1; fi; \
	done; [ $$fail -eq 0 ]

# ---------------------------------------------------------------- mutants
# Each deliberate fault of tb/mutants.tsv (twig_seq) and tb/lin_solve/mutants.tsv (lin_solve, its
# benches built at the default set) on a copy of the tree against the test named for it, with a
# summary per table. A survivor, a row that no longer applies, a build error or a time-out fails.
MUTANT_TABLE := tb/mutants.tsv
LS_MUTANT_TABLE := tb/lin_solve/mutants.tsv
mutant_ids = $(shell awk -F'\t' '!/^\#/ && NF {print $$1}' $(1))
MUTANT_IDS = $(call mutant_ids,$(MUTANT_TABLE))
LS_MUTANT_IDS = $(call mutant_ids,$(LS_MUTANT_TABLE))
mutants: cases ls_cases_def
	rm -rf $(BUILD)/mut
	mkdir -p $(BUILD)/mut
	touch $(BUILD)/mut/results.txt $(BUILD)/mut/ls_results.txt
	$(MAKE) -k -j4 $(addprefix mutant_,$(MUTANT_IDS)) $(addprefix ls_mutant_,$(LS_MUTANT_IDS)) || true
	@fail=0; for table in twig_seq:results.txt:$(words $(MUTANT_IDS)) \
	    lin_solve:ls_results.txt:$(words $(LS_MUTANT_IDS)); do \
	  IFS=: read -r name file rows <<<"$$table"; results=$(BUILD)/mut/$$file; \
	  sort $$results; \
	  total=$$(wc -l <$$results); killed=$$(grep -c ' KILLED ' $$results); \
	  waived=$$(grep -c ' WAIVED ' $$results); \
	  echo "mutants: $$name: $$killed of $$total killed, $$waived waived (table rows: $$rows)"; \
	  [ $$rows -gt 0 ] && [ $$total -eq $$rows ] && [ $$((killed + waived)) -eq $$total ] \
	    && [ $$waived -le 2 ] || fail=1; \
	done; [ $$fail -eq 0 ]

mutant_%:
	bash tb/mutant.sh $(MUTANT_TABLE) $* $(BUILD) >>$(BUILD)/mut/results.txt

ls_mutant_%:
	bash tb/mutant.sh $(LS_MUTANT_TABLE) $* $(BUILD) >>$(BUILD)/mut/ls_results.txt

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
# gatesim_rtl runs the same bench on the RTL, in Verilator: Icarus does not take the units'
# interface ports.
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
	$(VERILATOR) --binary --timing -Wno-fatal -Wno-lint -Wno-style $(GATE_DEFINES) \
	  -f rtl/twig_seq.f tb/gate/tb_gate.sv --top-module tb_gate --Mdir $(GATE_DIR)/rtl_obj \
	  -o sim >$(GATE_DIR)/gatesim_rtl.build.log 2>&1 \
	  || { tail -20 $(GATE_DIR)/gatesim_rtl.build.log; exit 1; }
	$(GATE_DIR)/rtl_obj/sim +vectors=$(GATE_DIR)/vectors.txt >$(GATE_DIR)/gatesim_rtl.log 2>&1; \
	  rc=$$?; tail -5 $(GATE_DIR)/gatesim_rtl.log; \
	  [ $$rc -eq 0 ] && grep -q '^TEST PASSED' $(GATE_DIR)/gatesim_rtl.log \
	    && ! grep -q '^ERROR' $(GATE_DIR)/gatesim_rtl.log

# ---------------------------------------------------------------- syn_timing (outside CI)
# twig_seq through the stock flow up to floorplan at the constraint file's clock (10 ns; set
# CLOCK_PERIOD_NS=20 for the floor), then syn/report_timing.tcl: slack per corner, the worst path
# into each unit and the response-accept path. Results under $(BUILD)/syn_timing; the target fails
# when the report is incomplete or a setup slack is negative.
SYN_CORES ?= 2
.PHONY: syn_timing
syn_timing:
	mkdir -p $(BUILD)/syn_timing
	TMPDIR=/tmp $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath syn/config.mk) \
	  WORK_HOME=$(abspath $(BUILD))/syn_timing NUM_CORES=$(SYN_CORES) floorplan
	TMPDIR=/tmp $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath syn/config.mk) \
	  WORK_HOME=$(abspath $(BUILD))/syn_timing NUM_CORES=$(SYN_CORES) run \
	  RUN_SCRIPT=$(abspath syn/report_timing.tcl) >$(BUILD)/syn_timing/report.log 2>&1 \
	  || { tail -20 $(BUILD)/syn_timing/report.log; exit 1; }
	@grep -E '^(TIMING_|clk |vclk )' $(BUILD)/syn_timing/report.log
	@grep -q '^TIMING_DONE' $(BUILD)/syn_timing/report.log || { echo "syn_timing: report incomplete"; exit 1; }
	@! grep -E '^TIMING_(UNIT|ACCEPT) ' $(BUILD)/syn_timing/report.log | awk '$$3 ~ /^-/' | grep . \
	  || { echo "syn_timing: negative setup slack"; exit 1; }

# ---------------------------------------------------------------- ls_pnr (outside CI)
# lin_solve at its defaults through the stock flow (syn/lin_solve/config.mk, 50 MHz), results under
# $(BUILD)/ls_pnr, then the same report and targets as twig_seq's layout.
.PHONY: ls_pnr ls_pnr_report
ls_pnr:
	mkdir -p $(BUILD)/ls_pnr
	TMPDIR=/tmp $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath syn/lin_solve/config.mk) \
	  WORK_HOME=$(abspath $(BUILD))/ls_pnr NUM_CORES=$(NUM_CORES)
	$(MAKE) ls_pnr_report

ls_pnr_report:
	$(PYTHON3) syn/pnr_report.py $(abspath syn/lin_solve/config.mk) $(abspath $(BUILD))/ls_pnr

# ---------------------------------------------------------------- ls_gatesim (outside CI)
# tb/lin_solve/gate/tb_ls_gate.sv in Icarus on lin_solve's final netlist from ls_pnr (LS_GATE_NETLIST=
# for another) with the kit's cell models, from X, against vectors the model writes;
# ls_gatesim_rtl runs the same bench on the RTL in Verilator (Icarus does not take interface ports).
LS_GATE_DIR := $(BUILD)/ls_gate
LS_GATE_NETLIST ?= $(BUILD)/ls_pnr/results/sky130hd/lin_solve/base/6_final.v
.PHONY: ls_gatesim ls_gatesim_rtl

$(LS_GATE_DIR)/vectors.txt: tb/lin_solve/gate/gen_vectors.py $(wildcard model/*.py) $(VENV)/.stamp
	$(PYTHON) tb/lin_solve/gate/gen_vectors.py $@

ls_gatesim:
	@test -s $(LS_GATE_NETLIST) || { echo "ls_gatesim: no netlist $(LS_GATE_NETLIST) (run make ls_pnr)"; exit 1; }
	@for model in $(HD_MODELS); do test -s $$model || { echo "ls_gatesim: no $$model"; exit 1; }; done
	$(MAKE) $(LS_GATE_DIR)/vectors.txt
	$(IVERILOG) -g2012 -DFUNCTIONAL -DUNIT_DELAY='#1' -s tb_ls_gate -o $(LS_GATE_DIR)/ls_gatesim.vvp \
	  $(HD_MODELS) $(LS_GATE_NETLIST) tb/lin_solve/gate/tb_ls_gate.sv >$(LS_GATE_DIR)/ls_gatesim.build.log 2>&1 \
	  || { cat $(LS_GATE_DIR)/ls_gatesim.build.log; echo "ls_gatesim: Icarus could not build the bench"; exit 1; }
	$(VVP) -n $(LS_GATE_DIR)/ls_gatesim.vvp +vectors=$(LS_GATE_DIR)/vectors.txt >$(LS_GATE_DIR)/ls_gatesim.log 2>&1; \
	  rc=$$?; tail -5 $(LS_GATE_DIR)/ls_gatesim.log; \
	  [ $$rc -eq 0 ] && grep -q '^TEST PASSED' $(LS_GATE_DIR)/ls_gatesim.log && ! grep -q '^ERROR' $(LS_GATE_DIR)/ls_gatesim.log

ls_gatesim_rtl: $(LS_GATE_DIR)/vectors.txt
	$(VERILATOR) --binary --timing -Wno-fatal -Wno-lint -Wno-style \
	  -f rtl/lin_solve/lin_solve.f tb/lin_solve/gate/tb_ls_gate.sv --top-module tb_ls_gate \
	  --Mdir $(LS_GATE_DIR)/rtl_obj -o sim >$(LS_GATE_DIR)/ls_gatesim_rtl.build.log 2>&1 \
	  || { tail -20 $(LS_GATE_DIR)/ls_gatesim_rtl.build.log; exit 1; }
	$(LS_GATE_DIR)/rtl_obj/sim +vectors=$(LS_GATE_DIR)/vectors.txt >$(LS_GATE_DIR)/ls_gatesim_rtl.log 2>&1; \
	  rc=$$?; tail -5 $(LS_GATE_DIR)/ls_gatesim_rtl.log; \
	  [ $$rc -eq 0 ] && grep -q '^TEST PASSED' $(LS_GATE_DIR)/ls_gatesim_rtl.log \
	    && ! grep -q '^ERROR' $(LS_GATE_DIR)/ls_gatesim_rtl.log

# ---------------------------------------------------------------- ls_syn (outside CI)
# lin_solve at N=16 M=8 L=8 T_MAX=32 through the stock flow on sky130hd up to floorplan at 20 ns and
# at 10 ns, then the pre-route setup slack per corner and the worst path into ls_elim; results
# under $(BUILD)/ls_syn/p20 and p10.
LS_SYN_CORES ?= 2
ls_syn:
	mkdir -p $(BUILD)/ls_syn
	$(foreach period,20 10,CLOCK_PERIOD_NS=$(period) LS_WIDEST=1 TMPDIR=/tmp $(MAKE) -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(abspath syn/lin_solve/config.mk) WORK_HOME=$(abspath $(BUILD))/ls_syn/p$(period) \
	  NUM_CORES=$(LS_SYN_CORES) floorplan && \
	  CLOCK_PERIOD_NS=$(period) LS_WIDEST=1 TMPDIR=/tmp $(MAKE) -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(abspath syn/lin_solve/config.mk) WORK_HOME=$(abspath $(BUILD))/ls_syn/p$(period) \
	  NUM_CORES=$(LS_SYN_CORES) run RUN_SCRIPT=$(abspath syn/lin_solve/report_timing.tcl) &&) true
