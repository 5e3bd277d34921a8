# Gate-level top-level test: one case of the cluster testbench with part of the
# design replaced by a synthesized or routed netlist. Included by the Makefile.

GATE_DIR      := $(BUILD)/gate-top
GATE_CASE     ?= smoke
GATE_SPIKE    ?= 1
GATE_PARAMS   ?=
GATE_JOBS     ?= $(JOBS)
GATE_LIB_DIR  := $(FLOW_HOME)/platforms/asap7/lib/NLDM
GATE_LIBERTY  := $(addprefix $(GATE_LIB_DIR)/,asap7sc7p5t_AO_RVT_TT_nldm_211120.lib.gz \
                 asap7sc7p5t_INVBUF_RVT_TT_nldm_220122.lib.gz \
                 asap7sc7p5t_OA_RVT_TT_nldm_211120.lib.gz \
                 asap7sc7p5t_SEQ_RVT_TT_nldm_220123.lib \
                 asap7sc7p5t_SIMPLE_RVT_TT_nldm_211120.lib.gz)
GATE_MODELS   := $(MACRO_MODELS)

# GATE_REPLACES names an RTL module, whose every instance then takes the
# netlist under the module's name, or an instance path below the cluster such as
# gen_tile[0].u_tile.gen_bank[0].u_bank, which alone takes the netlist under a
# name of its own.
GATE_BY_PATH  := $(findstring .,$(GATE_REPLACES))$(findstring [,$(GATE_REPLACES))
GATE_NAME     := $(if $(GATE_BY_PATH),tri_gate_netlist,$(GATE_REPLACES))

# Module names of hierarchical netlists hold a '$', so GATE_MODULE is taken
# unexpanded.
GATE_TOP_MODULE = $(value GATE_MODULE)

# The gate build carries no coverage and does not use ccache, so its build
# time is that of a clean build. It leaves out the kernel trace, whose monitors
# read signals inside the vector units and cores.
GATE_VFLAGS   := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
                 --x-assign unique --x-initial unique -O2 -j $(GATE_JOBS) $(TOP_CXX_OPT) \
                 +define+TRI_GATE_TOP

# The programs and expectations of the cases, from their plusargs in dv/top.mk
GATE_INPUTS    = $(foreach c,$(GATE_CASE),$(patsubst +hex=%,%,$(filter +hex=%,$(args_$(c)))) \
                 $(patsubst +expect=%,%,$(filter +expect=%,$(args_$(c)))))

# GATE_CASE may name several cases, which run one after another on the one
# build. run_top.sh starts the flops of the netlist from random values, as it
# does every unreset register. The Spike options gain those that gate_top.py
# writes for a tri_core or tri_vec netlist, whose hart has no commit log or no
# vector write log.
GATE_ROW       = $(foreach c,$(GATE_CASE),printf '%s|%s|%s|%s\n' '$(c)' \
                 '$(args_$(c))' \
                 '$(if $(filter 1,$(GATE_SPIKE)),$(spike_$(c)))' \
                 '$(spikeopt_$(c)) '"$$netlist_options";)

.PHONY: gate-top gate-debug

gate-top: flow-check $(GATE_INPUTS)
	@test -n "$(GATE_NETLIST)" -a -n '$(GATE_TOP_MODULE)' -a -n "$(GATE_REPLACES)" || \
	  { echo "name GATE_NETLIST, GATE_MODULE and GATE_REPLACES"; exit 1; }
	@test -f "$(GATE_NETLIST)" || { echo "no netlist $(GATE_NETLIST)"; exit 1; }
	@test -n "$(strip $(GATE_CASE))" -a -z "$(filter-out $(TOP_TESTS) $(GATE_TESTS),$(GATE_CASE))" || \
	  { echo "no top-level case $(filter-out $(TOP_TESTS) $(GATE_TESTS),$(GATE_CASE))"; exit 1; }
	rm -rf $(GATE_DIR)
	@mkdir -p $(GATE_DIR)/netlist $(GATE_DIR)/obj
	python3 dv/gate/flatten.py --netlist $(GATE_NETLIST) --module '$(GATE_TOP_MODULE)' \
	  --name $(GATE_NAME) $(addprefix --liberty ,$(GATE_LIBERTY)) \
	  $(addprefix --macro ,$(GATE_MODELS)) --out $(GATE_DIR)/netlist/$(GATE_NAME).v
	python3 dv/gate/gate_top.py --rtl $(RTL_F) --sim $(SIM_F) --tb dv/tb/tb.f \
	  $(addprefix --checker ,$(TOP_CHECKERS)) --top tri_cluster \
	  --netlist $(GATE_DIR)/netlist/$(GATE_NAME).v --name $(GATE_NAME) \
	  --replaces '$(GATE_REPLACES)' $(addprefix --param ,$(GATE_PARAMS)) --out $(GATE_DIR)
	@echo "gate-top: building the testbench, log $(GATE_DIR)/build.log"
	@OBJCACHE= python3 dv/gate/measure.py --out $(GATE_DIR)/build_time.txt \
	  --log $(GATE_DIR)/build.log $(VERILATOR) $(GATE_VFLAGS) -Mdir $(GATE_DIR)/obj \
	  --top-module tb_cluster -f $(GATE_DIR)/gate.f -o tb_cluster > /dev/null || \
	  { tail -40 $(GATE_DIR)/build.log; exit 1; }
	@echo "gate-top: build $$(cat $(GATE_DIR)/build_time.txt)"
	@grep -E "^- Verilator: (Built|Walltime)" $(GATE_DIR)/build.log | sed 's/^- /gate-top: /'
	@netlist_options=$$(cat $(GATE_DIR)/spike_options.txt) && \
	  { $(GATE_ROW) } > $(GATE_DIR)/cases.txt
	@PYTHON=$(PYTHON) bash dv/scripts/run_top.sh $(GATE_DIR) $(GATE_DIR)/cases.txt 1 $(SEED); \
	  status=$$?; \
	  for c in $(GATE_CASE); do \
	    sed -n "s/^hart .* not compared, .*/gate-top: $$c, &/p" $(GATE_DIR)/$$c.log; \
	  done; \
	  exit $$status

# DEBUG CASE ON A CORE NETLIST
# dbg_gate with the tri_core netlist in place of hart 0's core, then the comparison of its
# halts and steps with Spike (dv/top.mk). GATE_NETLIST names the netlist.
GATE_DEBUG_CORE := gen_tile[0].u_tile.gen_core[0].u_core

gate-debug:
	@$(MAKE) --no-print-directory gate-top GATE_MODULE=tri_core GATE_REPLACES='$(GATE_DEBUG_CORE)' \
	  GATE_CASE=dbg_gate; status=$$?; \
	  $(call dbg_gate_halts,$(GATE_DIR)) || status=1; exit $$status
