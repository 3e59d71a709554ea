# COVERAGE
# Under COVERAGE=1 every test builds its testbench with coverage into build/cov and each
# simulation writes its own data file into build/cov/data (cov_file in the Makefile). CI runs
# its tests that way and then calls coverage-report. make coverage runs the same tests itself.
COV_DATA_LOGS := $(COV_BUILD)/logs
COV_EXCLUSIONS := dv/coverage/exclusions.tsv
COV_JOBS ?= 2
# Every test of the CI set that simulates. test-latency-target only reads the figure of
# test-top-latency.
COV_TESTS ?= $(filter-out test-model tables-check test-latency-target,$(TESTS))

.PHONY: coverage coverage-report

# One test under COVERAGE=1. A test that fails leaves no data behind, so it cannot count.
cov-test-%:
	@mkdir -p $(COV_DATA_LOGS)
	@$(MAKE) --no-print-directory COVERAGE=1 BUILD=$(COV_BUILD) $* > $(COV_DATA_LOGS)/$*.log 2>&1 \
	  && echo "coverage run $*: pass" \
	  || { rm -f $(COV_DATA)/$*.dat $(COV_DATA)/$*.*.dat; \
	       echo "coverage run $*: FAIL (log $(COV_DATA_LOGS)/$*.log)"; exit 1; }

# The top-level testbench and its case files are built first, so that the top-level tests
# can run side by side.
coverage:
	@start=$$(date +%s); rm -rf $(COV_DATA); \
	$(MAKE) --no-print-directory cov-test-build-top || exit 1; \
	$(MAKE) --no-print-directory -k -j $(COV_JOBS) $(addprefix cov-test-,$(COV_TESTS)); \
	code=$$?; \
	$(MAKE) --no-print-directory coverage-report || code=1; \
	echo "coverage took $$(( $$(date +%s) - start )) s"; exit $$code

# Merges the data of every test in COV_TESTS, each of which must have left at least one file
coverage-report:
	@missing=0; files=; \
	for test in $(COV_TESTS); do \
	  found=$$(ls $(COV_DATA) 2> /dev/null | grep -E "^$$test(\.[A-Za-z0-9_]+)?\.dat$$"); \
	  if [ -z "$$found" ]; then echo "coverage: no data file of $$test"; missing=1; fi; \
	  for name in $$found; do files="$$files $(COV_DATA)/$$name"; done; \
	done; \
	[ $$missing -eq 0 ] || exit 1; \
	echo "coverage: merging $$(echo $$files | wc -w) data files of $(words $(COV_TESTS)) tests"; \
	verilator_coverage --write $(COV_BUILD)/merged.dat $$files || exit 1; \
	rm -rf $(COV_BUILD)/annotated; \
	verilator_coverage --annotate $(COV_BUILD)/annotated --annotate-min 1 \
	  $(COV_BUILD)/merged.dat > /dev/null || exit 1; \
	$(PYTHON) scripts/coverage_report.py --data $(COV_BUILD)/merged.dat \
	  --exclusions $(COV_EXCLUSIONS) --out $(COV_BUILD)/report.txt
