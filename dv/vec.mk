# Vector unit tests: the tri_vec unit testbench on Spike-derived cases and the long random
# suites. Included by the Makefile.

BUILD       ?= $(abspath build)
PYTHON      ?= python3
SPIKE       ?= spike
VEC_SEED    ?= 1
VEC_UNIT_LONG_SEEDS ?= 5
VEC_GEN_DEPS := dv/tests/gen/gen_vec_unit.py dv/tests/gen/vec_isa.py

# The unit cases are generated on Spike in the flow, two vtypes per instruction
$(BUILD)/unit/vec/cases.txt: $(VEC_GEN_DEPS)
	@mkdir -p $(dir $@)
	$(PYTHON) dv/tests/gen/gen_vec_unit.py --seed $(VEC_SEED) --spike $(SPIKE) --out $@

build-unit-vec: $(BUILD)/unit/vec/cases.txt
run-unit-vec: override PLUSARGS += +cases=$(BUILD)/unit/vec/cases.txt

# LONG SUITE (outside CI)
# Every instruction on every vtype for several seeds, then long random programs on tb_core.
test-vec-long: build-unit-vec
	@mkdir -p $(BUILD)/unit/vec/long $(COV_DIR)
	@passed=0; failed=0; \
	seeds=$$(seq 1 $(VEC_UNIT_LONG_SEEDS)) && [ -n "$$seeds" ] || \
	  { echo "test-vec-long: no unit seeds from VEC_UNIT_LONG_SEEDS=$(VEC_UNIT_LONG_SEEDS)"; exit 1; }; \
	for seed in $$seeds; do \
	  cases=$(BUILD)/unit/vec/long/cases_$$seed.txt; log=$(BUILD)/unit/vec/long/run_$$seed.log; \
	  if ! $(PYTHON) dv/tests/gen/gen_vec_unit.py --full --seed $$seed --spike $(SPIKE) \
	       --out $$cases > /dev/null; then \
	    echo "CASE unit_full_$$seed: FAIL generator"; failed=$$((failed+1)); continue; fi; \
	  (cd $(BUILD)/unit/vec && ./tb_vec +cases=$$cases +verilator+seed+$$seed \
	    +verilator+rand+reset+2 $(call COV_ARG,unit_vec_long_$$seed) > $$log 2>&1); \
	  grep -E '^CASE .*FAIL' $$log | head -20; \
	  if grep -qE '^vec: [0-9]+ passed, 0 failed' $$log; then \
	    echo "CASE unit_full_$$seed: PASS $$(grep -E '^vec: ' $$log)"; passed=$$((passed+1)); \
	  else echo "CASE unit_full_$$seed: FAIL $$(grep -E '^vec: ' $$log || echo no closing line)"; \
	    failed=$$((failed+1)); fi; \
	done; \
	if $(PYTHON) dv/scripts/core_tests.py --build $(BUILD)/unit/core --spike $(SPIKE) \
	     --jobs $(JOBS) --seeds 0 --irq-seeds 0 --minimal-seeds 0 --vec-seeds 40 \
	     --vec-length 2000 --only 'random_vec' $(if $(filter 1,$(COVERAGE)),--coverage $(COV_DIR)/core_vec_long_) \
	     > $(BUILD)/unit/vec/long/core.log 2>&1; then \
	  passed=$$((passed+1)); echo "CASE core_random_vec: PASS"; \
	else failed=$$((failed+1)); grep -E '^CASE .*FAIL' $(BUILD)/unit/vec/long/core.log; \
	  echo "CASE core_random_vec: FAIL $$(tail -1 $(BUILD)/unit/vec/long/core.log)"; fi; \
	echo "vec-long: $$passed passed, $$failed failed"; [ $$failed -eq 0 ]

.PHONY: test-vec-long
