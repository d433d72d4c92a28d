# line and branch coverage of the RTL and the cover points of the plan, merged from the data that
# the top-level tests leave under Verilator

COV_OUT = $(BUILD)/cov
COV_TARGET ?= 90
COV_EXCLUDE = dv/coverage_exclusions.txt
COV_POINT_EXCLUDE = dv/cover_exclusions.txt
COV_PLAN = doc/verification.rst
COV_RUNS = $(TB_OUT)/verilator
COV_TESTS ?= $(TB_IDS_CI)

# The tests run through test-verilator, once per make call, so make test coverage runs them once
# and make coverage alone runs them itself. A known failure may have left no data. The report
# alone (make coverage-report) reads the tests of COV_TESTS as they last ran.
.PHONY: coverage
coverage: test-verilator
	dv/tb/summary.sh --data coverage.dat $(COV_RUNS) $(TB_KNOWN) $(TB_IDS_CI)
	$(MAKE) --no-print-directory coverage-report

# The cover properties are left out of the line figures, where each would count as a line. The
# type filter takes one glob, and *n* keeps the types line and branch but not user. Both parts
# run, so one report shows every miss.
.PHONY: coverage-report
coverage-report:
	rm -rf $(COV_OUT)
	mkdir -p $(COV_OUT)
	verilator_coverage --filter-type '*n*' --write-info $(COV_OUT)/rtl.info \
	  $$(for test in $(COV_TESTS); do \
	       [ -s $(COV_RUNS)/$$test/coverage.dat ] && echo $(COV_RUNS)/$$test/coverage.dat; \
	     done)
	status=0; \
	$(PYTHON) dv/tb/coverage.py --info $(COV_OUT)/rtl.info --exclude $(COV_EXCLUDE) \
	  --target $(COV_TARGET) --known $(TB_KNOWN) --report $(COV_OUT)/report.txt || status=1; \
	$(PYTHON) dv/tb/cover_points.py --plan $(COV_PLAN) --exclude $(COV_POINT_EXCLUDE) \
	  --runs $(COV_RUNS) --known $(TB_KNOWN) --report $(COV_OUT)/report.txt $(COV_TESTS) \
	  || status=1; \
	exit $$status
