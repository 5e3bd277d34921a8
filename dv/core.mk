# Core-level tests: directed and random programs on tb_core, compared with Spike.
# Included by the Makefile; also usable alone with make -f dv/core.mk.

BUILD       ?= $(abspath build)
PYTHON      ?= python3
SPIKE       ?= spike
JOBS        ?= $(shell nproc)
CORE_SEEDS  ?= 20
CORE_LENGTH ?= 4000
COVERAGE    ?= 1
COV_DIR     ?= $(BUILD)/cov

# Builds tb_core through build-unit-core, then runs every case in build/unit/core/runs.
# CORE_FLAGS=--build-only builds the testbenches that CASES needs, and --no-build runs them.
test-core:
	$(PYTHON) dv/scripts/core_tests.py --build $(BUILD)/unit/core --spike $(SPIKE) --jobs $(JOBS) \
	  --seeds $(CORE_SEEDS) --length $(CORE_LENGTH) $(if $(CASES),--only '$(CASES)') \
	  $(if $(filter 1,$(COVERAGE)),--coverage $(COV_DIR)/core_) $(CORE_FLAGS)

.PHONY: test-core
