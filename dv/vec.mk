# Vector unit tests: the tri_vec unit testbench on Spike-derived cases and the long random
# suites. Included by the Makefile.

BUILD       ?= $(abspath build)
PYTHON      ?= python3
SPIKE       ?= spike
VEC_SEED    ?= 1
VEC_LONG_SEEDS ?= 5
VEC_GEN_DEPS := dv/tests/gen/gen_vec_unit.py dv/tests/gen/vec_isa.py

# The unit cases are generated on Spike in the flow, two vtypes per instruction
$(BUILD)/unit/vec/cases.txt: $(VEC_GEN_DEPS)
	@mkdir -p $(dir $@)
	$(PYTHON) dv/tests/gen/gen_vec_unit.py --seed $(VEC_SEED) --spike $(SPIKE) --out $@

build-unit-vec: $(BUILD)/unit/vec/cases.txt
run-unit-vec: PLUSARGS += +cases=$(BUILD)/unit/vec/cases.txt

# LONG SUITE (outside CI)
# Every instruction on every vtype for several seeds, then long random programs on tb_core.
test-vec-long: build-unit-vec
	@mkdir -p $(BUILD)/unit/vec/long
	@fail=0; \
	for seed in $$(seq 1 $(VEC_LONG_SEEDS)); do \
	  cases=$(BUILD)/unit/vec/long/cases_$$seed.txt; \
	  $(PYTHON) dv/tests/gen/gen_vec_unit.py --full --seed $$seed --spike $(SPIKE) --out $$cases \
	    || { echo "CASE vec_long_$$seed: FAIL generator"; fail=1; continue; }; \
	  (cd $(BUILD)/unit/vec && ./tb_vec +cases=$$cases +verilator+seed+$$seed \
	    > long/run_$$seed.log 2>&1); \
	  tail -1 $(BUILD)/unit/vec/long/run_$$seed.log | grep -q ': [0-9]* passed, 0 failed' \
	    || { grep -E '^CASE .*FAIL' $(BUILD)/unit/vec/long/run_$$seed.log | head -20; fail=1; }; \
	  grep -E '^vec: ' $(BUILD)/unit/vec/long/run_$$seed.log || { echo "CASE vec_long_$$seed: FAIL no closing line"; fail=1; }; \
	done; \
	$(PYTHON) dv/scripts/core_tests.py --build $(BUILD)/unit/core --spike $(SPIKE) --jobs $(JOBS) \
	  --seeds 0 --irq-seeds 0 --minimal-seeds 0 --vec-seeds 40 --vec-length 2000 \
	  --only 'random_vec' || fail=1; \
	exit $$fail

.PHONY: test-vec-long
