# Synthesis and layout through the OpenROAD flow, of one block or of all.
# Included by the Makefile; also usable alone with make -f syn/flow.mk.

ROOT       ?= $(abspath .)
BUILD      ?= $(ROOT)/build
BLOCK_F    ?= rtl/tri_cluster.f
FLOW_CORES ?= $(shell nproc)
TIMING_FROM ?=
BLOCK_PARAMS ?=

# Without BLOCK, make synth takes the full cluster and make pnr every block of
# syn/blocks.txt.
FULL_DESIGN   := tri_cluster
LAYOUT_LIST   := $(ROOT)/syn/blocks.txt
LAYOUT_BLOCKS := $(shell awk '!/^\#/ && NF { print $$1 }' $(LAYOUT_LIST))

ifneq ($(filter synth-timing pnr-resume pnr-check paths synth-modules module-timing xstart,$(MAKECMDGOALS)),)
  ifeq ($(strip $(BLOCK)),)
    $(error name the top module, for example make synth-timing BLOCK=tri_bank)
  endif
endif

SYN_DIR := $(BUILD)/syn/$(BLOCK)
PNR_DIR := $(BUILD)/pnr/$(BLOCK)
FLOW_RESULT_PATH := asap7/$(BLOCK)/base

# FLOW INVOCATION
# Each run reads a copy of rtl/ and syn/ taken when it starts, so edits made
# while it runs do not reach it. Yosys's ABC hangs under a long TMPDIR, so a
# short one is set. $(1) is the work folder.
define take_snapshot
	rm -rf $(1)
	mkdir -p $(1)/src
	cp -r $(ROOT)/rtl $(ROOT)/syn $(1)/src/
	date -u > $(1)/src/revision.txt
	git -C $(ROOT) rev-parse HEAD >> $(1)/src/revision.txt || true
	git -C $(ROOT) status --short -- rtl syn >> $(1)/src/revision.txt || true
	echo "parameters $(strip $(BLOCK_PARAMS))" >> $(1)/src/revision.txt
endef

# A fixed mmap threshold and two malloc arenas let OpenROAD hand freed router
# windows back, which took 5% off tri_vlsu's detailed routing memory.
flow_make = TMPDIR=/tmp TIMING_FROM="$(TIMING_FROM)" VERILOG_TOP_PARAMS="$(BLOCK_PARAMS)" \
  MALLOC_MMAP_THRESHOLD_=131072 MALLOC_ARENA_MAX=2 \
  $(MAKE) --no-print-directory \
  -C $(1) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(1)/src/syn/config.mk FLOW_SRC=$(1)/src \
  WORK_HOME=$(1) BLOCK=$(BLOCK) BLOCK_F=$(BLOCK_F) NUM_CORES=$(FLOW_CORES)

# TIMING_CORNER=WC or BC times one corner of a synthesized netlist, with only
# that corner's Liberty read. Its summary and log take the corner's name, as in
# timing_synth_WC.txt. The full cluster's netlist needs it: OpenROAD went past
# the 23 GB of the build machine with both corners. TIMING_REG2REG=0 leaves out
# the worst register-to-register report, which the cluster's netlist does not
# fit with even at one corner.
TIMING_CORNER ?=
TIMING_REG2REG ?= 1
# TIMING_SDC names other constraints for make pnr-check to time a routed
# design with, such as syn/constraint.sdc after it has changed.
TIMING_SDC ?=
timing_name = timing_$(1)$(if $(TIMING_CORNER),_$(TIMING_CORNER))

flow_timing = TIMING_STAGE=$(2) TIMING_NAME=$(call timing_name,$(2)) TIMING_REG2REG=$(TIMING_REG2REG) \
  TIMING_SDC_FILE=$(if $(TIMING_SDC),$(abspath $(TIMING_SDC))) \
  $(call flow_make,$(1)) run \
  RUN_SCRIPT=$(ROOT)/syn/timing.tcl RUN_LOG_NAME_STEM=$(call timing_name,$(2)) \
  $(if $(TIMING_CORNER),CORNERS=$(TIMING_CORNER))

# A negative slack in the summary fails the target. $(1) is the summary
# file and $(2) the checks to apply (setup_ws, hold_ws).
define check_slack
	@awk -v checks="$(2)" 'BEGIN { n = split(checks, names, " ") } \
	  $$1 == "corner" { for (i = 3; i < NF; i += 2) for (k = 1; k <= n; k++) \
	    if ($$i == names[k] && $$(i + 1) < 0) { print "negative " $$i " at " $$2; bad = 1 } } \
	  END { exit bad }' $(1)
endef

.PHONY: synth pnr pnr-all pnr-resume pnr-check pnr-results paths synth-timing synth-modules module-timing xstart flow-check

flow-check:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	@test -f $(FLOW_HOME)/Makefile || { echo "no flow in $(FLOW_HOME)"; exit 1; }

# SYNTHESIS AND TIMING
# Timing comes from the synthesized netlist, before the floorplan's timing
# repair and before placement, so wires are not counted. The reset paths are
# timed in the routed run only.
define time_synth
	$(call flow_timing,$(SYN_DIR),synth)
	@cat $(SYN_DIR)/reports/$(FLOW_RESULT_PATH)/$(call timing_name,synth).txt
	$(call check_slack,$(SYN_DIR)/reports/$(FLOW_RESULT_PATH)/$(call timing_name,synth).txt,setup_ws)
endef

ifeq ($(strip $(BLOCK)),)
synth:
	$(MAKE) --no-print-directory -f $(ROOT)/syn/flow.mk ROOT=$(ROOT) BUILD=$(BUILD) \
	  BLOCK=$(FULL_DESIGN) synth
else
synth: flow-check
	$(call take_snapshot,$(SYN_DIR))
	$(call flow_make,$(SYN_DIR)) synth
	@tail -n 40 $(SYN_DIR)/reports/$(FLOW_RESULT_PATH)/synth_stat.txt
	$(time_synth)
endif

# Times the netlist of the last make synth BLOCK=<top> again, after a change
# of the timing script
synth-timing: flow-check
	@test -f $(SYN_DIR)/results/$(FLOW_RESULT_PATH)/1_synth.odb || \
	  { echo "run make synth BLOCK=$(BLOCK) first"; exit 1; }
	$(time_synth)

# PATH GROUPS
# Times the netlist of the last make synth BLOCK=<top> again with
# syn/paths.tcl, which prints the worst path of each group it defines for
# that block (the core's decode path, the tile's bank ports and others).
paths: flow-check
	@test -f $(SYN_DIR)/results/$(FLOW_RESULT_PATH)/1_synth.odb || \
	  { echo "run make synth BLOCK=$(BLOCK) first"; exit 1; }
	$(call flow_make,$(SYN_DIR)) run RUN_SCRIPT=$(ROOT)/syn/paths.tcl RUN_LOG_NAME_STEM=paths

# Cells and area of each module of the last make synth BLOCK=<top>, with its
# submodules, and its number of instances in the block
synth-modules:
	@test -f $(SYN_DIR)/reports/$(FLOW_RESULT_PATH)/synth_stat.txt || \
	  { echo "run make synth BLOCK=$(BLOCK) first"; exit 1; }
	@python3 $(ROOT)/syn/module_stat.py $(SYN_DIR)/reports/$(FLOW_RESULT_PATH)/synth_stat.txt $(BLOCK)

# MODULE TIMING
# Times one module of the netlist of the last make synth BLOCK=<top> on its
# own with the same constraints, for example a tile of the cluster
# (MODULE=<name in the netlist>, with a backslash before each bracket of a
# name that holds an instance path). The summary is timing_module.txt.
module-timing: flow-check
	@test -n "$(MODULE)" || { echo "name the module, for example MODULE=tri_core"; exit 1; }
	@test -f $(SYN_DIR)/results/$(FLOW_RESULT_PATH)/1_2_yosys.v || \
	  { echo "run make synth BLOCK=$(BLOCK) first"; exit 1; }
	TIMING_MODULE='$(value MODULE)' $(call flow_timing,$(SYN_DIR),module)
	@cat $(SYN_DIR)/reports/$(FLOW_RESULT_PATH)/$(call timing_name,module).txt

# PLACE AND ROUTE
# pnr-check times the routed design of the last make pnr of the block again
# and checks it, and pnr-results prints the figures of every routed block.
ifeq ($(strip $(BLOCK)),)
pnr: pnr-all
else
pnr: flow-check
	$(call take_snapshot,$(PNR_DIR))
	$(call flow_make,$(PNR_DIR)) finish
	$(MAKE) --no-print-directory -f $(ROOT)/syn/flow.mk ROOT=$(ROOT) BUILD=$(BUILD) \
	  BLOCK=$(BLOCK) pnr-check
endif

# EVERY BLOCK
# The blocks are laid out one after another, because the largest take most of
# the machine's memory in the detailed router. A block that fails does not stop
# the others, and the closing check fails for every block without a met result.
pnr-all: flow-check
	@mkdir -p $(BUILD)/pnr-log; status=0; \
	while read -r block file_list parameters; do \
	  case "$$block" in ""|"#"*) continue ;; esac; \
	  echo "pnr $$block: started $$(date -u +%H:%M:%S)"; \
	  $(MAKE) --no-print-directory -f $(ROOT)/syn/flow.mk ROOT=$(ROOT) BUILD=$(BUILD) \
	    BLOCK=$$block BLOCK_F=$$file_list BLOCK_PARAMS="$$parameters" FLOW_CORES=$(FLOW_CORES) \
	    pnr > $(BUILD)/pnr-log/$$block.log 2>&1 < /dev/null || \
	    { status=1; echo "pnr $$block: failed, see $(BUILD)/pnr-log/$$block.log"; }; \
	done < $(LAYOUT_LIST); \
	$(ROOT)/syn/results.sh $(addprefix $(BUILD)/pnr/,$(LAYOUT_BLOCKS)) || status=1; \
	exit $$status

# The flow keeps every finished step, so a run that stopped (a killed router,
# for example) continues from its last finished step with the same snapshot.
pnr-resume: BLOCK_PARAMS = $(shell sed -n 's/^parameters //p' $(PNR_DIR)/src/revision.txt 2>/dev/null)
pnr-resume: flow-check
	@test -d $(PNR_DIR)/src || { echo "no run of $(BLOCK) to resume"; exit 1; }
	$(call flow_make,$(PNR_DIR)) finish
	$(MAKE) --no-print-directory -f $(ROOT)/syn/flow.mk ROOT=$(ROOT) BUILD=$(BUILD) \
	  BLOCK=$(BLOCK) pnr-check

pnr-check: flow-check
	@test -f $(PNR_DIR)/results/$(FLOW_RESULT_PATH)/6_final.odb || \
	  { echo "no routed design of $(BLOCK), run make pnr BLOCK=$(BLOCK)"; exit 1; }
	$(call flow_timing,$(PNR_DIR),final)
	@cat $(PNR_DIR)/reports/$(FLOW_RESULT_PATH)/timing_final.txt
	$(ROOT)/syn/results.sh $(PNR_DIR)

pnr-results:
	$(ROOT)/syn/results.sh $(wildcard $(BUILD)/pnr/*)

# X START
# The routed netlist of the block starts from X in Icarus with the
# platform's cell models and our RAM models, and every output but payload must
# be known once reset ends (dv/gate/xstart.py).
XSTART_NETLIST ?= $(PNR_DIR)/results/$(FLOW_RESULT_PATH)/6_final.v
# Simulation models of the RAM macros, also read by make gate-top
MACRO_MODELS := $(wildcard $(ROOT)/rtl/sim/fakeram*.v $(ROOT)/rtl/sim/fakeregfile*.v)
# A block whose outputs are all register state names the outputs to check
# instead, for example XSTART_OUTPUTS=. for every output of tri_vec_regfile
XSTART_OUTPUTS ?=

xstart: flow-check
	@test -f $(XSTART_NETLIST) || { echo "no netlist $(XSTART_NETLIST)"; exit 1; }
	python3 $(ROOT)/dv/gate/xstart.py --top $(BLOCK) --netlist $(XSTART_NETLIST) \
	  --cells $(FLOW_HOME)/platforms/asap7/verilog/stdcell \
	  $(foreach model,$(MACRO_MODELS),--model $(model)) \
	  $(if $(XSTART_OUTPUTS),--outputs '$(XSTART_OUTPUTS)') --work $(BUILD)/gate/$(BLOCK)
