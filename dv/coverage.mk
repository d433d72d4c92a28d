# line and branch coverage of the RTL, merged from the data that the top-level tests leave under
# Verilator

COV_OUT = $(BUILD)/cov
COV_TARGET ?= 90
COV_EXCLUDE = dv/coverage_exclusions.txt
COV_RUNS = $(TB_OUT)/verilator

# The tests run through test-verilator, once per make call, so make test coverage runs them once
# and make coverage alone runs them itself. A known failure may have left no data.
.PHONY: coverage
coverage: test-verilator
	rm -rf $(COV_OUT)
	mkdir -p $(COV_OUT)
	dv/tb/summary.sh --data coverage.dat $(COV_RUNS) $(TB_KNOWN) $(TB_IDS_CI)
	verilator_coverage --write-info $(COV_OUT)/rtl.info \
	  $$(for test in $(TB_IDS_CI); do \
	       [ -s $(COV_RUNS)/$$test/coverage.dat ] && echo $(COV_RUNS)/$$test/coverage.dat; \
	     done)
	$(PYTHON) dv/tb/coverage.py --info $(COV_OUT)/rtl.info --exclude $(COV_EXCLUDE) \
	  --target $(COV_TARGET) --known $(TB_KNOWN) --report $(COV_OUT)/report.txt
