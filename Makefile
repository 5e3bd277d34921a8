# Triangulum-VPC build and test entry points

SHELL       := /bin/bash
ROOT        := $(abspath .)
BUILD       ?= $(ROOT)/build
JOBS        ?= $(shell nproc)
VERILATOR   ?= verilator
SEED        ?= 1
export TMPDIR ?= /tmp

RTL_F       := rtl/tri_cluster.f
SIM_F       := rtl/sim_models.f
INC         := +incdir+$(ROOT)/rtl/include

# SHIPPED BUILDS
BUILDS             := default minimal
PARAMS_default     := ENABLE_VECTOR=1 ENABLE_SECDED=1 ENABLE_PMP=1
PARAMS_minimal     := ENABLE_VECTOR=0 ENABLE_SECDED=0 ENABLE_PMP=0

# COVERAGE DATA
# The test builds carry line (with branch) and user coverage, and every run writes its own
# data file into $(COV_DIR), named by suite and case, for make coverage to merge.
COVERAGE    ?= 1
COV_DIR     := $(BUILD)/cov
VFLAGS_COV  := $(if $(filter 1,$(COVERAGE)),--coverage-line --coverage-user)
COV_ARG      = $(if $(filter 1,$(COVERAGE)),+verilator+coverage+file+$(COV_DIR)/$(1).dat)

VFLAGS_TB   := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
               --x-assign unique --x-initial unique -O2 -j $(JOBS) $(VFLAGS_COV)

# Units whose testbenches run in CI
CI_UNITS    := $(shell cat dv/ci_units.txt 2>/dev/null)
# Units whose mutants run in CI, the costly ones first
CI_MUTANTS  := $(shell cat dv/mutants/ci_units.txt 2>/dev/null)

# Verilator compiles through ccache when it is installed, so mutant copies and repeated builds
# reuse the objects of unchanged files
ifeq ($(origin OBJCACHE),undefined)
OBJCACHE    := $(if $(shell command -v ccache),ccache)
endif
CCACHE_DIR  ?= $(BUILD)/ccache
export OBJCACHE CCACHE_DIR

.PHONY: all ci lint elab test formal model mutants mutants-equiv clean help

all: lint elab test

# The checks ahead of the tests are single-threaded, so they run side by side. The coverage
# stage reads the data files of the test stage.
ci:
	$(MAKE) --no-print-directory -j $(JOBS) --output-sync=target lint elab formal
	$(MAKE) --no-print-directory test
	$(MAKE) --no-print-directory coverage
	$(MAKE) --no-print-directory mutants

help:
	@echo "make ci | lint | elab | formal | test | coverage | mutants | test-top-long | mutants-equiv | unit-<name> | model | synth [BLOCK=<top>] | pnr [BLOCK=<top>] | pnr-results | xstart BLOCK=<top> | gate-top GATE_NETLIST=<netlist> GATE_MODULE=<module> GATE_REPLACES=<module or path> | clean"

# LINT
lint: $(addprefix lint-,$(BUILDS)) lint-ctrl-reduced

# slang unused-signal warnings repeat the Verilator UNUSED checks, whose
# waivers carry the reasons
lint-%:
	@echo "lint $*: verilator -Wall"
	$(VERILATOR) --lint-only -Wall $(INC) -f $(RTL_F) -f $(SIM_F) rtl/lint_waivers.vlt \
	  --top-module tri_cluster $(addprefix -G,$(PARAMS_$*))
	@echo "lint $*: slang"
	slang --quiet -Wextra -Werror -Wno-unused $(INC) -f $(RTL_F) -f $(SIM_F) --top tri_cluster \
	  $(addprefix -G ,$(PARAMS_$*))

# tri_ctrl at its layout size, which the cluster never builds
CTRL_REDUCED_HARTS := 8
lint-ctrl-reduced:
	@echo "lint tri_ctrl PERF_HARTS=$(CTRL_REDUCED_HARTS): verilator -Wall"
	$(VERILATOR) --lint-only -Wall $(INC) rtl/sys/tri_ctrl.v rtl/lint_waivers.vlt --top-module tri_ctrl \
	  -GPERF_HARTS=$(CTRL_REDUCED_HARTS)
	@echo "lint tri_ctrl PERF_HARTS=$(CTRL_REDUCED_HARTS): slang"
	slang --quiet -Wextra -Werror -Wno-unused $(INC) rtl/sys/tri_ctrl.v --top tri_ctrl \
	  -G PERF_HARTS=$(CTRL_REDUCED_HARTS)

# ELABORATION CHECKS
elab: $(addprefix elab-,$(BUILDS))

elab-%:
	@mkdir -p $(BUILD)/elab
	PARAMS="$(PARAMS_$*)" yosys -q -l $(BUILD)/elab/$*.log -c syn/elab.tcl

# UNIT TESTBENCHES
# dv/unit/<name>/tb.f lists the sources, tb_<name> is the top, and the
# testbench prints a closing line and ends through $$finish or $$fatal.
# The generated files are compiled one by one rather than in groups, so a mutant copy
# recompiles only the files of the module it changes and takes the rest from ccache.
UNIT_GROUPS := --output-groups 0
# Unit testbenches are compiled at -O0. Their runs take seconds, and GCC takes over twice as
# long at Verilator's default -Os, in every unit build and every mutant copy. tb_core, whose
# suite runs over 150 programs, is compiled at -O1, which costs least in build and run together.
# tb_dma and tb_vperm stay at -Os, because some of their mutant rows run to the testbench's
# watchdog, which for tb_dma at -O0 takes longer than the mutant time limit.
UNIT_OPT ?= -O0
UNIT_OPT_core ?= -O1
UNIT_OPT_dma ?= -Os
UNIT_OPT_vperm ?= -Os
UNIT_CXX_OPT = -MAKEFLAGS OPT_FAST=$(or $(UNIT_OPT_$*),$(UNIT_OPT))
# UNIT_TOP_<name> and UNIT_F_<name> give a unit another top and file list.
build-unit-%:
	@mkdir -p $(BUILD)/unit/$*
	$(VERILATOR) $(VFLAGS_TB) $(UNIT_CXX_OPT) $(UNIT_GROUPS) $(INC) -Mdir $(BUILD)/unit/$* \
	  --top-module $(or $(UNIT_TOP_$*),tb_$*) -f $(or $(UNIT_F_$*),dv/unit/$*/tb.f) -o tb_$* \
	  > $(BUILD)/unit/$*/build.log 2>&1 \
	  || { tail -40 $(BUILD)/unit/$*/build.log; exit 1; }

run-unit-%:
	@mkdir -p $(COV_DIR)
	cd $(BUILD)/unit/$* && ./tb_$* +verilator+seed+$(SEED) +verilator+rand+reset+2 \
	  $(call COV_ARG,unit_$*) $(PLUSARGS) > run.log 2>&1; rc=$$?; tail -5 run.log; exit $$rc

# A unit's own plusargs are appended with override, because a PLUSARGS on the command line (a
# mutant row's case selection) would otherwise drop them.
# The tri_vec smoke test reads its generated program from dv/tests/cases
run-unit-vsmoke: override PLUSARGS += +cases=$(ROOT)/dv/tests/cases/vsmoke

# The permutation unit compares with results that Spike computed ahead of time
run-unit-vperm: override PLUSARGS += +cases=$(ROOT)/dv/tests/cases/vperm_spike.txt

unit-%: build-unit-%
	$(MAKE) --no-print-directory run-unit-$*

# TILE END OF THE DEBUG LINK
UNIT_F_tile_dbg := dv/unit/dbg/tile_dbg.f

# CROSSBAR WITH THE REAL BANK (outside CI)
# tb_xbar with every bank model replaced by tri_bank, run by make unit-xbar-realbank
UNIT_TOP_xbar-realbank := tb_xbar
UNIT_F_xbar-realbank   := dv/unit/xbar/tb_realbank.f
run-unit-xbar-realbank: override PLUSARGS += +seed=$(SEED)

# DMA RANDOM SUITE (outside CI)
# More seeds, abort points and random chains than the CI run of unit-dma
DMA_SEEDS ?= 1 2 3 4 5 6 7 8
unit-dma-long: build-unit-dma
	@mkdir -p $(COV_DIR); cd $(BUILD)/unit/dma && passed=0; failed=0; for s in $(DMA_SEEDS); do \
	  if ./tb_dma +seed=$$s +abort_rounds=20 +random_rounds=4 \
	       $(call COV_ARG,unit_dma_long_$$s) > long_$$s.log 2>&1; then \
	    passed=$$((passed+1)); \
	  else \
	    failed=$$((failed+1)); echo "FAIL seed_$$s"; grep -E "^CASE [^ ]+: FAIL" long_$$s.log; \
	  fi; \
	done; echo "dma_long: $$passed passed, $$failed failed"; [ $$failed -eq 0 ]

# TEST
test:
	@bash dv/run_tests.sh $(CI_UNITS)

# FORMAL
# Every proof must end in PASS. A failure, an error or an undecided proof
# (sby status other than PASS, or the time limit) fails the target.
FORMAL_PROOFS := addr_map bank_arb bank_resv bank_wfifo path vlsu_tags dma_stage \
                 dbg_halt dbg_cmd dbg_reset
FORMAL_LIMIT ?= 600

formal: $(addprefix formal-,$(FORMAL_PROOFS))
	@failed=0; for p in $(FORMAL_PROOFS); do \
	  cat $(BUILD)/formal/$$p.result; grep -q ": PASS" $(BUILD)/formal/$$p.result || failed=$$((failed+1)); \
	done; \
	echo "formal: $$failed failed of $(words $(FORMAL_PROOFS))"; [ $$failed -eq 0 ]

# Each proof leaves one result line; a failed proof fails the summary above, not its own target,
# so every proof runs
formal-%:
	@mkdir -p $(BUILD)/formal; rm -f $(BUILD)/formal/$*.result; start=$$(date +%s); \
	timeout $(FORMAL_LIMIT) sby -f -d $(BUILD)/formal/$* dv/formal/$*/$*.sby \
	  > $(BUILD)/formal/$*.log 2>&1; rc=$$?; \
	secs=$$(( $$(date +%s) - start )); \
	if [ $$rc -eq 0 ] && grep -q "DONE (PASS" $(BUILD)/formal/$*.log; then \
	  echo "formal $*: PASS ($$secs s)" > $(BUILD)/formal/$*.result; \
	else \
	  { echo "formal $*: FAIL rc=$$rc ($$secs s)"; tail -5 $(BUILD)/formal/$*.log; } \
	    > $(BUILD)/formal/$*.result; \
	fi

# The debug proofs hold proof tasks and a cover task, listed in the [tasks] section of the
# .sby file. Each task runs under the time limit, and the proof passes only when all end in PASS.
formal-dbg_%:
	@mkdir -p $(BUILD)/formal; rm -f $(BUILD)/formal/dbg_$*.result; start=$$(date +%s); failed=0; \
	tasks=$$(sed -n '/^\[tasks\]/,/^\[options\]/p' dv/formal/dbg_$*/dbg_$*.sby | grep -v '^\[' | grep .); \
	[ -n "$$tasks" ] || failed=1; \
	for task in $$tasks; do \
	  timeout $(FORMAL_LIMIT) sby -f -d $(BUILD)/formal/dbg_$*_$$task dv/formal/dbg_$*/dbg_$*.sby \
	    $$task > $(BUILD)/formal/dbg_$*_$$task.log 2>&1 || failed=1; \
	  grep -q "DONE (PASS" $(BUILD)/formal/dbg_$*_$$task.log || failed=1; \
	done; \
	secs=$$(( $$(date +%s) - start )); \
	if [ $$failed -eq 0 ]; then \
	  echo "formal dbg_$*: PASS ($$secs s)" > $(BUILD)/formal/dbg_$*.result; \
	else \
	  { echo "formal dbg_$*: FAIL ($$secs s)"; tail -n 3 $(BUILD)/formal/dbg_$*_*.log; } \
	    > $(BUILD)/formal/dbg_$*.result; \
	fi

# Bounded check and covers of the vector response unit, outside CI (about seven minutes)
formal-vlsu-rsp:
	@mkdir -p $(BUILD)/formal
	sby -f -d $(BUILD)/formal/vlsu_rsp_bmc dv/formal/vlsu_rsp/vlsu_rsp.sby bmc
	sby -f -d $(BUILD)/formal/vlsu_rsp_cover dv/formal/vlsu_rsp/vlsu_rsp.sby cover

# MUTANTS
# Rows with an equivalence proof report its committed result in CI, and make mutants-equiv
# reruns the proofs (IDS= for some of them) and rewrites dv/mutants/equiv/status.tsv.
# The core rows run one program each, so their copies of tb_core are compiled at -O0.
mutants:
	UNIT_OPT_core=-O0 bash dv/mutants/run.sh $(CI_MUTANTS)

mutants-equiv:
	bash dv/mutants/run.sh --equiv $(IDS)

# PROTOCOL MODELS (outside CI)
model:
	bash dv/murphi/run.sh $(BUILD)/model

# FORMAT (outside CI)
# Verible with the committed settings rewrites every RTL file, and
# format-check only reports the files it would change.
RTL_SOURCES := $(sort $(shell find rtl -name '*.v'))
VERIBLE_FLAGS := --flagfile=rtl/verible_format.flags

format:
	verible-verilog-format $(VERIBLE_FLAGS) --inplace $(RTL_SOURCES)

format-check:
	verible-verilog-format $(VERIBLE_FLAGS) --verify --inplace $(RTL_SOURCES)

clean:
	rm -rf $(BUILD)

include syn/flow.mk
include dv/core.mk
include dv/top.mk
include dv/gate/gate.mk
include dv/vec.mk
include dv/vlsu.mk
include dv/coverage/coverage.mk

# The cluster without vector units, SECDED and PMP
test-top-minimal:
	$(MAKE) --no-print-directory test-top TOP_CONFIG=minimal
