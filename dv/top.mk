# Top-level tests: programs, model expectations and the cluster testbench.
# Included by the Makefile; also usable alone with make -f dv/top.mk.

SHELL       := /bin/bash
BUILD       ?= $(abspath build)
JOBS        ?= $(shell nproc)
VERILATOR   ?= verilator
SEED        ?= 1
RTL_F       ?= rtl/tri_cluster.f
SIM_F       ?= rtl/sim_models.f
INC         ?= +incdir+rtl/include
VFLAGS_TB   ?= --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
               --x-assign unique --x-initial unique -O2 -j $(JOBS)

# TOP_CONFIG=minimal builds the cluster without vector units, SECDED and PMP.
TOP_CONFIG  ?= default
ifeq ($(TOP_CONFIG),minimal)
TOP_BUILD   := $(BUILD)/top-minimal
TOP_GFLAGS  := -GENABLE_VECTOR=0 -GENABLE_SECDED=0 -GENABLE_PMP=0
else
TOP_BUILD   := $(BUILD)/top
TOP_GFLAGS  :=
endif
TOP_CASES   := dv/tests/cases
TOP_CHECKERS := $(wildcard dv/checkers/*.sv)
RISCV_CC    ?= riscv64-unknown-elf-gcc
RISCV_OBJCOPY ?= riscv64-unknown-elf-objcopy
PYTHON      ?= python3
RISCV_FLAGS := -march=rv32imac_zicsr_zifencei -mabi=ilp32 -mcmodel=medany -O2 \
               -nostdlib -nostartfiles -ffreestanding -I$(TOP_CASES) -T $(TOP_CASES)/link.ld

# PROGRAMS
TOP_PROGRAMS := smoke addrmap order amo amo_lrsc resv waw lat_local hammer barrier \
                fencei refill_err buserr irq_ext event timer dma_kernel dma_hammer dma_abort
TOP_EXPECTS  := smoke addrmap order amo amo_ecc resv hammer buserr secded dma_mixed dma_accept \
                dma_hammer dma_abort dma_raster

src_amo_lrsc := amo.S
def_amo_lrsc := -DUSE_LRSC

$(TOP_BUILD)/prog/%.elf: $(TOP_CASES)/crt0.S $(TOP_CASES)/tri_test.h $(TOP_CASES)/link.ld \
                         $(wildcard $(TOP_CASES)/*.S $(TOP_CASES)/*.c)
	@mkdir -p $(dir $@)
	$(RISCV_CC) $(RISCV_FLAGS) $(def_$*) -o $@ $(TOP_CASES)/crt0.S \
	  $(or $(addprefix $(TOP_CASES)/,$(src_$*)),$(wildcard $(TOP_CASES)/$*.S $(TOP_CASES)/$*.c))

$(TOP_BUILD)/prog/%.hex: $(TOP_BUILD)/prog/%.elf
	$(RISCV_OBJCOPY) -O verilog $< $@

$(TOP_BUILD)/expect/%.txt: $(TOP_CASES)/%.ops dv/model/tri_model.py
	@mkdir -p $(dir $@)
	$(PYTHON) dv/model/tri_model.py $< -o $@

top-programs: $(foreach p,$(TOP_PROGRAMS),$(TOP_BUILD)/prog/$(p).hex) \
              $(foreach e,$(TOP_EXPECTS),$(TOP_BUILD)/expect/$(e).txt)

# TESTBENCH
$(TOP_BUILD)/obj/tb_cluster: $(wildcard dv/tb/*.sv dv/tb/*.svh) $(TOP_CHECKERS) \
                             $(wildcard rtl/*/*.v rtl/include/*.vh) $(RTL_F)
	@mkdir -p $(TOP_BUILD)/obj
	$(VERILATOR) $(VFLAGS_TB) $(INC) $(TOP_GFLAGS) -Mdir $(TOP_BUILD)/obj --top-module tb_cluster \
	  -f $(RTL_F) -f $(SIM_F) -f dv/tb/tb.f $(TOP_CHECKERS) -o tb_cluster \
	  > $(TOP_BUILD)/build.log 2>&1 || { tail -40 $(TOP_BUILD)/build.log; exit 1; }

top-lint:
	$(VERILATOR) --lint-only --timing -Wall -Wno-fatal $(INC) --top-module tb_cluster \
	  -f $(RTL_F) -f $(SIM_F) -f dv/tb/tb.f

# TESTS (name, then plusargs; P and E name the program and the expectation)
P = +hex=$(TOP_BUILD)/prog/$(1).hex
E = +expect=$(TOP_BUILD)/expect/$(1).txt
TOP_TESTS := host_regs host_bursts smoke addrmap order order_stress amo_add amo_lrsc \
             amo_add_ecc amo_lrsc_ecc resv waw lat_local hammer barrier reset fencei \
             refill_err buserr irq_ext event timer secded dma_mixed dma_hammer dma_accept \
             dma_raster dma_abort_ecc
ifeq ($(TOP_CONFIG),minimal)
# These inject ECC errors, which need SECDED.
TOP_TESTS := $(filter-out addrmap amo_add_ecc amo_lrsc_ecc buserr secded dma_abort_ecc,$(TOP_TESTS))
endif

args_host_regs    := +test=host_regs
args_host_bursts  := +test=host_bursts +ops=200
args_smoke        := +test=program $(call P,smoke) $(call E,smoke) +harts=0001
args_addrmap      := +test=addr_probe $(call P,addrmap) $(call E,addrmap) +harts=ffff
args_order        := +test=program $(call P,order) $(call E,order) +harts=ffff \
                     +host_traffic=60000
args_order_stress := +test=program $(call P,order) $(call E,order) +harts=ffff \
                     +host_traffic=60000 +mem_interleave=1 +mem_stall=50 +mem_jitter=40 \
                     +host_stall=50 +host_gap=30
args_amo_add      := +test=program $(call P,amo) $(call E,amo) +harts=ffff
args_amo_lrsc     := +test=program $(call P,amo_lrsc) $(call E,amo) +harts=ffff
args_amo_add_ecc  := +test=program $(call P,amo) $(call E,amo_ecc) +harts=ffff
args_amo_lrsc_ecc := +test=program $(call P,amo_lrsc) $(call E,amo_ecc) +harts=ffff
args_resv         := +test=program $(call P,resv) $(call E,resv) +harts=0003
args_waw          := +test=program $(call P,waw) +harts=8421
args_lat_local    := +test=program $(call P,lat_local) +harts=0001 +check_uncontended \
                     +poll=20000
args_hammer       := +test=program $(call P,hammer) $(call E,hammer) +harts=ffff \
                     +host_traffic=3e814 +check_latency
args_barrier      := +test=program $(call P,barrier) +harts=ffff +bar_mask=ffff +check_barrier
args_reset        := +test=reset $(call P,hammer) $(call E,hammer) +harts=ffff \
                     +host_traffic=3e814 +timeout=300000
args_fencei       := +test=program $(call P,fencei) +harts=0001
args_refill_err   := +test=program $(call P,refill_err) +harts=0003
args_buserr       := +test=program $(call P,buserr) $(call E,buserr) +harts=0001
args_irq_ext      := +test=program $(call P,irq_ext) +harts=0201
args_event        := +test=program $(call P,event) +harts=ffff
args_timer        := +test=program $(call P,timer) +harts=ffff
args_secded       := +test=secded $(call E,secded)
args_dma_mixed    := +test=dma $(call P,dma_kernel) $(call E,dma_mixed) +harts=ffff +check_latency
args_dma_hammer   := +test=dma $(call P,dma_hammer) $(call E,dma_hammer) +harts=ffff \
                     +host_traffic=3e814 +check_latency +timeout=400000
# The memory answers at full rate here, since its random R stall alone would
# keep the channel under 90%.
args_dma_accept   := +test=dma $(call P,dma_kernel) $(call E,dma_accept) +harts=ffff \
                     +check_latency +bandwidth_target=90 +mem_stall=0 +timeout=600000
# One-beat rows, printed against the bound 16 / (120 + 1) of the DMA specification
args_dma_raster   := +test=dma $(call P,dma_kernel) $(call E,dma_raster) +harts=ffff \
                     +bandwidth_bound=13 +mem_stall=0 +timeout=600000
args_dma_abort_ecc := +test=dma_abort_ecc $(call P,dma_abort) $(call E,dma_abort) +harts=ffff

# Data-race-free programs are also compared with Spike commit by commit:
# number of harts Spike runs, harts compared (hex), Spike steps.
spike_smoke       := 1 0001 100000
spike_order       := 16 ffff 1000000
spike_waw         := 16 8421 300000
spike_lat_local   := 1 0001 100000

define top_case
$(1)) args="$(args_$(1))"; spike="$(spike_$(1))";;
endef

# Each test runs in its own simulation; a test without a PASS line failed.
test-top: $(TOP_BUILD)/obj/tb_cluster top-programs
	@cd $(TOP_BUILD) && passed=0; failed=0; \
	for t in $(or $(TESTS),$(TOP_TESTS)); do \
	  case $$t in $(foreach t,$(TOP_TESTS),$(call top_case,$(t))) \
	    *) echo "CASE $$t: FAIL (no such test)"; failed=$$((failed+1)); continue;; esac; \
	  start=$$SECONDS; mkdir -p commit; \
	  [ -n "$$spike" ] && args="$$args +commit_log=commit/$${t}_hart"; \
	  ./obj/tb_cluster +verilator+seed+$(SEED) +seed=$(SEED) $$args > $$t.log 2>&1; rc=$$?; \
	  grep -E '^(LATENCY|BARRIER|BANDWIDTH|DMA abort)' $$t.log; \
	  if [ $$rc -eq 0 ] && [ -n "$$spike" ]; then \
	    read -r harts mask steps <<< "$$spike"; \
	    prog=$$(sed -E 's/.*\+hex=([^ ]*).*/\1/' <<< "$$args"); \
	    $(PYTHON) $(abspath dv/tb/tri_spike.py) $${prog%.hex}.elf --harts $$harts --hart-mask $$mask \
	      --steps $$steps --rtl-prefix commit/$${t}_hart --name $$t >> $$t.log 2>&1 || rc=1; \
	  fi; \
	  if [ $$rc -eq 0 ] && grep -qE "^CASE [^ ]+: PASS" $$t.log; then \
	    echo "CASE $$t: PASS ($$((SECONDS-start)) s)"; passed=$$((passed+1)); \
	  else \
	    echo "CASE $$t: FAIL (exit $$rc, log $(TOP_BUILD)/$$t.log)"; grep -m3 ERROR $$t.log; \
	    failed=$$((failed+1)); fi; \
	done; \
	echo "top: $$passed passed, $$failed failed"; [ $$failed -eq 0 ]

# SPIKE CROSS-CHECK
# The self-checking programs that need no testbench service also run on
# Spike, whose final words must agree with the model.
TOP_SPIKE := smoke:1:100000:smoke order:16:1000000:order hammer:16:300000:hammer \
             amo:16:300000:amo amo_lrsc:16:300000:amo waw:16:300000: lat_local:1:100000:

top-spike: top-programs
	@passed=0; failed=0; \
	for entry in $(TOP_SPIKE); do \
	  IFS=: read -r prog harts steps expect <<< "$$entry"; \
	  if $(PYTHON) dv/tb/tri_spike.py $(TOP_BUILD)/prog/$$prog.elf --harts $$harts --steps $$steps \
	     $${expect:+--expect $(TOP_BUILD)/expect/$$expect.txt}; then passed=$$((passed+1)); \
	  else failed=$$((failed+1)); fi; \
	done; \
	echo "top-spike: $$passed passed, $$failed failed"; [ $$failed -eq 0 ]

.PHONY: top-programs top-lint test-top top-spike
.SECONDARY:
