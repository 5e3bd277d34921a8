# LONG RANDOM RUN OF THE VECTOR LOAD-STORE UNIT (outside CI)
# Several seeds with many more random instructions than the CI run of unit-vlsu.
VLSU_SEEDS  ?= 1 2 3 4 5 6 7 8
VLSU_RANDOM ?= 4000

unit-vlsu-long: build-unit-vlsu
	@cd $(BUILD)/unit/vlsu && passed=0; failed=0; for s in $(VLSU_SEEDS); do \
	  if ./tb_vlsu +seed=$$s +random_count=$(VLSU_RANDOM) > long_$$s.log 2>&1 && \
	     grep -qE '^vlsu: [0-9]+ passed, 0 failed' long_$$s.log; then \
	    passed=$$((passed+1)); echo "CASE seed_$$s: PASS $$(grep -E '^vlsu: ' long_$$s.log)"; \
	  else \
	    failed=$$((failed+1)); grep -E '^CASE [^ ]+: FAIL' long_$$s.log | head -20; \
	    echo "CASE seed_$$s: FAIL $$(grep -E '^vlsu: ' long_$$s.log || echo no closing line)"; \
	  fi; \
	done; echo "vlsu_long: $$passed passed, $$failed failed"; [ $$failed -eq 0 ]

.PHONY: unit-vlsu-long
