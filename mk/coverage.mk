# LINE AND BRANCH COVERAGE
# The whole test list runs again in a build folder of its own, every top-level
# case on the one coverage build of the testbench and the unit tests on their
# own coverage builds, so the results of a normal test run are left alone.
VERILATOR_COVERAGE ?= verilator_coverage
COVERAGE_BUILD := $(BUILD)/coverage
COVERAGE_JOBS ?= $(JOBS)
COVERAGE_EXCLUDE := mk/coverage_exclude.txt
COVERAGE_LINE_TARGET := 90
COVERAGE_BRANCH_TARGET := 90

# Coverage adds one set-up function with a call for every point of every
# instance. Left whole, its file alone had not compiled after 28 minutes.
# A file that the report leaves out whole is built without coverage, because
# the generated tables hold a point for every entry and most of the compile.
COVERAGE_OFF_VLT := $(COVERAGE_BUILD)/coverage_off.vlt
COVERAGE_SIM_FLAGS := $(VERILATOR_SIM_FLAGS) --coverage-line --output-split-cfuncs 1000 $(COVERAGE_OFF_VLT)

$(COVERAGE_OFF_VLT): $(COVERAGE_EXCLUDE)
	@mkdir -p $(@D)
	@{ echo '`verilator_config'; \
		awk '!/^#/ && NF && $$1 !~ /@/ { printf "coverage_off -file \"%s\"\n", $$1 }' $<; } > $@

.PHONY: coverage coverage-run coverage-report
coverage: coverage-run
	@$(MAKE) --no-print-directory coverage-report

# The testbench is built first and alone, on every core, because it takes
# longest. A failed build shows as failed cases.
COVERAGE_MAKE := $(MAKE) --no-print-directory BUILD=$(COVERAGE_BUILD) TB_COVERAGE=1 \
	VERILATOR_SIM_FLAGS='$(COVERAGE_SIM_FLAGS)'

coverage-run: $(COVERAGE_OFF_VLT)
	@rm -f $(COVERAGE_BUILD)/test/*/result $(COVERAGE_BUILD)/test/*/coverage.dat
	@$(COVERAGE_MAKE) tb-build || true
	@$(COVERAGE_MAKE) -k -j $(COVERAGE_JOBS) $(addprefix test-,$(TESTS)) || true

# Only tests that passed and left a coverage file are merged. Any other test
# fails the target after the figures are printed, unless it is a listed known
# issue, which is named. The cover points are read from the run logs of the
# passing top-level cases.
COVERAGE_TB_TESTS := $(filter-out $(UNIT_TESTS),$(TESTS))

coverage-report:
	@dir=$(COVERAGE_BUILD); rm -rf $$dir/merged.dat $$dir/summary.txt $$dir/missed.txt $$dir/annotated; \
	files=""; bad=""; logs=""; \
	for t in $(TESTS); do \
		r=$$(cat $$dir/test/$$t/result 2>/dev/null || echo missing); \
		if [ "$$r" = pass ] && [ -s $$dir/test/$$t/coverage.dat ]; then files="$$files $$dir/test/$$t/coverage.dat"; \
			if echo " $(COVERAGE_TB_TESTS) " | grep -q " $$t "; then logs="$$logs $$dir/test/$$t/sim.log"; fi; \
		elif [ "$$r" = pass ] && echo " $(TB_JUDGE_TESTS) " | grep -q " $$t "; then :; \
		elif [ "$$r" = pass ] && echo " $(COVERAGE_RERUN_TESTS) " | grep -q " $$t "; then \
			echo "left out of coverage: $$t, a rerun of a known issue's case"; \
		elif echo " $(KNOWN_FAIL) " | grep -q " $$t "; then echo "known issue left out of coverage: $$t"; \
		else bad="$$bad $$t"; fi; \
	done; \
	[ -n "$$files" ] || { echo "FAIL: no coverage files"; exit 1; }; \
	echo "merging $$(echo $$files | wc -w) coverage files"; \
	$(VERILATOR_COVERAGE) --write $$dir/merged.dat $$files > $$dir/merge.log 2>&1 || { cat $$dir/merge.log; echo "FAIL: merge"; exit 1; }; \
	$(VERILATOR_COVERAGE) --annotate $$dir/annotated --annotate-all --annotate-min 1 $$dir/merged.dat \
		> $$dir/annotate.log 2>&1 || { cat $$dir/annotate.log; echo "FAIL: annotate"; exit 1; }; \
	set -o pipefail; $(PYTHON) mk/coverage_report.py $$dir/merged.dat --exclude $(COVERAGE_EXCLUDE) \
		--line-target $(COVERAGE_LINE_TARGET) --branch-target $(COVERAGE_BRANCH_TARGET) \
		--missed $$dir/missed.txt --cover-logs $$logs --known $(KNOWN_FAIL) | tee $$dir/summary.txt; rc=$$?; \
	[ -z "$$bad" ] || { echo "FAIL: failed or incomplete tests left out of coverage:$$bad" | tee -a $$dir/summary.txt; exit 1; }; \
	exit $$rc
