# LONG RANDOM RUN OF THE VECTOR LOAD-STORE UNIT (outside CI)
# Several seeds with many more random instructions than the CI run of unit-vlsu, on the
# default build and on a second testbench build without PMP for hart 14 (tile 3).
VLSU_SEEDS  ?= 1 2 3 4 5 6 7 8
VLSU_RANDOM ?= 4000

build-unit-vlsu-nopmp:
	@mkdir -p $(BUILD)/unit/vlsu_nopmp
	$(VERILATOR) $(VFLAGS_TB) -MAKEFLAGS OPT_FAST=$(UNIT_OPT) $(UNIT_GROUPS) $(INC) -GENABLE_PMP=0 -GHART_ID=14 -Mdir $(BUILD)/unit/vlsu_nopmp \
	  --top-module tb_vlsu -f dv/unit/vlsu/tb.f -o tb_vlsu > $(BUILD)/unit/vlsu_nopmp/build.log 2>&1 \
	  || { tail -40 $(BUILD)/unit/vlsu_nopmp/build.log; exit 1; }

unit-vlsu-long: build-unit-vlsu build-unit-vlsu-nopmp
	@mkdir -p $(COV_DIR); passed=0; failed=0; \
	for run in $(addprefix vlsu:,$(VLSU_SEEDS)) vlsu_nopmp:1 vlsu_nopmp:2; do \
	  dir=$(BUILD)/unit/$${run%%:*}; s=$${run##*:}; log=$$dir/long_$$s.log; \
	  if (cd $$dir && ./tb_vlsu +seed=$$s +random_count=$(VLSU_RANDOM) \
	        $(call COV_ARG,unit_$${run%%:*}_long_$$s) > $$log 2>&1) && \
	     grep -qE '^vlsu: [0-9]+ passed, 0 failed' $$log; then \
	    passed=$$((passed+1)); echo "CASE $${run%%:*}_seed_$$s: PASS $$(grep -E '^vlsu: ' $$log)"; \
	  else \
	    failed=$$((failed+1)); grep -E '^CASE [^ ]+: FAIL|Assertion failed' $$log | head -20; \
	    echo "CASE $${run%%:*}_seed_$$s: FAIL $$(grep -E '^vlsu: ' $$log || echo no closing line)"; \
	  fi; \
	done; echo "vlsu_long: $$passed passed, $$failed failed"; [ $$failed -eq 0 ]

.PHONY: build-unit-vlsu-nopmp unit-vlsu-long
