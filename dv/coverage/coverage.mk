# COVERAGE
# The instrumented CI runs leave their Verilator data files in $(BUILD)/cov. The report merges
# them, removes the points of dv/coverage/exclusions.txt and checks the line and branch targets
# of the shipped RTL and every cover point of the bound checkers.

coverage:
	@bash dv/coverage/report.sh $(BUILD)

.PHONY: coverage
