# ALL CHECKS ON ONE POOL
# make check starts the proofs first, then lint and elaboration, and runs the
# coverage builds, the whole test list and every mutant row as jobs of one make
# pool, so that no core waits for a phase to end. Each phase writes a PHASE line
# with its wall time, and the longest tests, builds and mutant rows are listed
# at the end.

# The testbench build is the longest single job and every top-level case waits
# for it, so it goes first and takes more cores than a unit build.
CI_TB_BUILD_JOBS ?= $(JOBS)
CI_UNIT_BUILD_JOBS ?= 2
CI_PROOF_JOBS ?= 4

MUTANT_IDS := $(shell awk -F'\t' 'NR > 1 && $$1 !~ /^\#/ && NF >= 6 { print $$1 }' dv/mutants/table.tsv)

# Tests that took longest in the last timed run, longest first (wall seconds of
# one .ci/run on eight cores: model 826, throughput_long 485, the drops cases
# 484 and 463, symbol_floor 288, edge_shoulder 175, detection shards 98 to 169,
# accuracy 148, tbg_no_context 138). They start as soon as their build is
# ready, ahead of the mutant rows and the short tests. The unit tests among
# them (model checks the signal model on every modelled case of the test
# list, alone on one core) start right after the testbench build, with their
# own builds, because started last they held the pool open long after every
# other job had ended.
CI_LONG_TESTS := model throughput_long drops_dpreset drops_backpressure symbol_floor edge_shoulder \
	$(filter detection_r%,$(TB_DETECTION_SHARDS)) accuracy tbg_no_context \
	$(filter detection_empty_%,$(TB_DETECTION_SHARDS)) hop_strong_2m frame_end edge_late_2m edge_early_2m \
	arm_order agc_step_2m acq arm_shared_2m all_detect_64 random_plan low_snr throughput hop_strong_16m \
	drain_worst_r0 throughput_half capacity_min throughput_empty capacity_short drain_worst_r1 \
	drain_worst_r2 drain_worst_r3
CI_ORDER := $(foreach t,$(CI_LONG_TESTS),$(filter $(t),$(TESTS)))
CI_ORDER := $(CI_ORDER) $(filter-out $(CI_ORDER),$(TESTS))
CI_LONG_UNIT_TESTS := $(filter $(UNIT_TESTS),$(foreach t,$(CI_LONG_TESTS),$(filter $(t),$(TESTS))))

.PHONY: ci-pool ci-times $(addprefix mutant-,$(MUTANT_IDS))

# Each row runs on a copy of the tree with a one-core build, into the results
# folder of dv/mutants/run.sh, which sums the rows up afterwards. The copy's
# make must not inherit this pool's coverage settings.
$(addprefix mutant-,$(MUTANT_IDS)): mutant-%:
	@env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL JOBS=1 BUILD=$(BUILD) dv/mutants/run.sh one $*

# Goals are started in this order as job slots free up: the testbench build,
# the long unit tests, the top-level cases (longest first), the unit builds,
# the mutant rows and the other unit tests. A goal whose build is still running
# waits while later ones start.
ci-pool: $(COVERAGE_OFF_VLT)
	@rm -f $(COVERAGE_BUILD)/test/*/result $(COVERAGE_BUILD)/test/*/coverage.dat
	@$(COVERAGE_MAKE) -k -j $(JOBS) \
		TB_BUILD_FLAGS='--build-jobs $(CI_TB_BUILD_JOBS)' UNIT_BUILD_FLAGS='--build-jobs $(CI_UNIT_BUILD_JOBS)' \
		tb-build \
		$(addprefix test-,$(CI_LONG_UNIT_TESTS)) \
		$(addprefix test-,$(filter-out $(UNIT_TESTS),$(CI_ORDER))) \
		$(addprefix unit-build-,$(UNIT_BUILDS)) \
		$(addprefix mutant-,$(MUTANT_IDS)) \
		$(addprefix test-,$(filter-out $(CI_LONG_UNIT_TESTS),$(filter $(UNIT_TESTS),$(CI_ORDER)))) || true

# Wall and processor times of the last pool, longest first, and the processor
# time of each kind of job in minutes. A processor time is the user and system
# time of a job's children as the shell's times builtin reports it, so a unit
# test's figure leaves out its generator, which only the pool's total holds.
ci_cpu = awk 'NR == 2 { for (i = 1; i <= 2; i++) { split($$i, part, "m"); total += part[1] * 60 + part[2] } } \
	END { printf "%.1f\n", total }'

ci-times:
	@echo "longest tests (wall s, processor time):"; for t in $(TESTS); do \
		[ -f $(COVERAGE_BUILD)/test/$$t/seconds ] && \
		echo "$$(cat $(COVERAGE_BUILD)/test/$$t/seconds) $$t $$(tail -1 $(COVERAGE_BUILD)/test/$$t/cpu 2>/dev/null)"; \
	done | sort -nr | head -25 | awk '{ printf "  %5d %-28s user %s sys %s\n", $$1, $$2, $$3, $$4 }'
	@echo "builds (wall s, processor s):"; for f in $(COVERAGE_BUILD)/tb_coverage/seconds $(COVERAGE_BUILD)/unit/*/seconds; do \
		[ -f $$f ] && echo "$$(cat $$f) $$($(ci_cpu) $$(dirname $$f)/cpu) $$(basename $$(dirname $$f))"; \
	done | sort -nr | awk '{ printf "  %5d %7.1f %s\n", $$1, $$2, $$3 }'
	@echo "longest mutant rows (wall s, processor s):"; for f in $(COVERAGE_BUILD)/mutants/rows/*.time; do \
		[ -f $$f ] && echo "$$(cat $$f) $$($(ci_cpu) $${f%.time}.cpu)"; \
	done | sort -k2,2nr | head -10 | awk '{ printf "  %5d %7.1f %s\n", $$2, $$3, $$1 }'
	@sum() { for f in "$$@"; do [ -f $$f ] && $(ci_cpu) $$f; done | awk '{ total += $$1; n++ } END { printf "%7.1f min in %d jobs", total / 60, n }'; }; \
	echo "processor time by kind of job:"; \
	echo "  testbench coverage build      $$(sum $(COVERAGE_BUILD)/tb_coverage/cpu)"; \
	echo "  unit coverage builds          $$(sum $(COVERAGE_BUILD)/unit/*/cpu)"; \
	echo "  top-level cases               $$(sum $(addsuffix /cpu,$(addprefix $(COVERAGE_BUILD)/test/,$(filter-out $(UNIT_TESTS),$(TESTS)))))"; \
	echo "  unit tests                    $$(sum $(addsuffix /cpu,$(addprefix $(COVERAGE_BUILD)/test/,$(UNIT_TESTS))))"; \
	echo "  mutant rows                   $$(sum $(COVERAGE_BUILD)/mutants/rows/*.cpu)"; \
	echo "  the pool as a whole           $$(sum $(BUILD)/pool.cpu)"; \
	echo "  proofs                        $$(sum $(BUILD)/formal.cpu)"; \
	echo "  lint and elaboration          $$(sum $(BUILD)/static.cpu)"

# A phase line gives the seconds from the start of make check to the phase's end
# and the phase's own wall time.
check:
	@mkdir -p $(BUILD) $(COVERAGE_BUILD); rm -rf $(COVERAGE_BUILD)/mutants/rows $(BUILD)/*.cpu; \
	begin=$$(date +%s); \
	phase() { echo "PHASE $$1: $$(( $$(date +%s) - $$2 )) s, ended at $$(( $$(date +%s) - begin )) s"; }; \
	( t=$$(date +%s); $(MAKE) --no-print-directory -k -j $(CI_PROOF_JOBS) formal > $(BUILD)/formal.log 2>&1; \
		rc=$$?; echo "PHASE formal: $$(( $$(date +%s) - t )) s, ended at $$(( $$(date +%s) - begin )) s" >> $(BUILD)/formal.log; \
		times > $(BUILD)/formal.cpu; exit $$rc ) & proofs=$$!; \
	( t=$$(date +%s); rc=0; $(MAKE) --no-print-directory lint > $(BUILD)/lint.log 2>&1 || rc=1; \
		echo "PHASE lint: $$(( $$(date +%s) - t )) s, ended at $$(( $$(date +%s) - begin )) s" >> $(BUILD)/lint.log; \
		t=$$(date +%s); $(MAKE) --no-print-directory elab >> $(BUILD)/lint.log 2>&1 || rc=1; \
		echo "PHASE elab: $$(( $$(date +%s) - t )) s, ended at $$(( $$(date +%s) - begin )) s" >> $(BUILD)/lint.log; \
		times > $(BUILD)/static.cpu; exit $$rc ) & static=$$!; \
	rc=0; t=$$(date +%s); ( $(MAKE) --no-print-directory ci-pool; times > $(BUILD)/pool.cpu ); \
	phase "tests, coverage builds and mutant rows" $$t; \
	wait $$static || rc=1; cat $(BUILD)/lint.log; \
	echo "TEST RESULTS"; $(MAKE) --no-print-directory test-summary BUILD=$(COVERAGE_BUILD) || rc=1; \
	echo "COVERAGE"; t=$$(date +%s); $(MAKE) --no-print-directory coverage-report || rc=1; phase "coverage report" $$t; \
	echo "MUTANTS"; t=$$(date +%s); JOBS=$(JOBS) BUILD=$(COVERAGE_BUILD) TESTS_DIR=$(COVERAGE_BUILD)/test \
		dv/mutants/run.sh summary || rc=1; phase "mutant summary" $$t; \
	t=$$(date +%s); wait $$proofs; proofs_rc=$$?; phase "wait for the proofs" $$t; cat $(BUILD)/formal.log; \
	[ $$proofs_rc -eq 0 ] || echo "FAIL: formal"; \
	$(MAKE) --no-print-directory ci-times; \
	[ -z "$$OBJCACHE" ] || ccache --show-stats; \
	phase "check" $$begin; \
	[ $$rc -eq 0 ] && [ $$proofs_rc -eq 0 ]
