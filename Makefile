SHELL := /bin/bash
BUILD ?= build
SEED ?= 1
JOBS ?= $(shell nproc)
PYTHON ?= python3
VERILATOR ?= verilator
SLANG ?= slang

HUB_F := rtl/jh_hub.f
HUB_TOP := jh_top

# The simulator's slow code (constructors, initial blocks and the coverage set-up,
# about a quarter of the top's C++) runs once per test, so it is compiled without
# optimization, which took nearly a third off the processor time of the top's build.
VERILATOR_SIM_FLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	--x-assign unique --x-initial unique -j $(JOBS) -O2 \
	-MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_GLOBAL=-O1
SIM_RUN_FLAGS := +verilator+rand+reset+2 +verilator+seed+$(SEED)

# COMPILER CACHE
# Every build compiles the simulator's run-time files again, and every mutant
# row rebuilds a whole unit testbench in its own copy of the tree, so objects
# are cached in the build folder. A copy inherits the cache and base folder of
# the tree that started it. OBJCACHE= turns the cache off, in the copies too.
ifneq ($(shell command -v ccache),)
export OBJCACHE ?= ccache
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache
export CCACHE_BASEDIR ?= $(CURDIR)
export CCACHE_NOHASHDIR := true
endif

TESTS :=
KNOWN_FAIL := $(shell sed -e 's/\#.*//' dv/known_issues.txt 2>/dev/null | awk 'NF {print $$1}')

.PHONY: all lint test elab clean test-summary mutants mutants-eqy check
all: lint elab test

include tools/tools.mk

# SIMULATION TEST RULE
# Tests that share a top module and a file list run on one binary, built once
# per make run in its own folder under $(BUILD)/unit. A failed build shows as
# failed tests. A build and a test leave their wall time in seconds and their
# processor time, as the shell's times builtin gives it, in cpu.
UNIT_TESTS :=
UNIT_BUILDS :=
unit_build_name = $(1)__$(subst /,_,$(basename $(2)))

# $(1) build name, $(2) top module, $(3) file list
define sim_build
UNIT_BUILDS += $(1)
.PHONY: unit-build-$(1)
unit-build-$(1):
	@mkdir -p $(BUILD)/unit/$(1)
	@rm -f $(BUILD)/unit/$(1)/build.status
	@start=$$$$(date +%s); \
	if $(VERILATOR) $(VERILATOR_SIM_FLAGS) $(UNIT_BUILD_FLAGS) -f $(3) --top-module $(2) -Mdir $(BUILD)/unit/$(1)/obj \
		> $(BUILD)/unit/$(1)/build.log 2>&1; then echo ok > $(BUILD)/unit/$(1)/build.status; \
		else echo fail > $(BUILD)/unit/$(1)/build.status; fi; \
	echo $$$$(( $$$$(date +%s) - start )) > $(BUILD)/unit/$(1)/seconds; times > $(BUILD)/unit/$(1)/cpu
endef

# $(1) test name, $(2) top module, $(3) file list, $(4) run arguments, $(5) generator command or empty
define sim_test
TESTS += $(1)
UNIT_TESTS += $(1)
$(if $(filter $(call unit_build_name,$(2),$(3)),$(UNIT_BUILDS)),,$(eval $(call sim_build,$(call unit_build_name,$(2),$(3)),$(2),$(3))))
.PHONY: test-$(1)
test-$(1): unit-build-$(call unit_build_name,$(2),$(3))
	@mkdir -p $(BUILD)/test/$(1)
	@rm -f $(BUILD)/test/$(1)/result
	@date +%s > $(BUILD)/test/$(1)/start
	@if [ -n "$(5)" ]; then $(5) $(BUILD)/test/$(1) > $(BUILD)/test/$(1)/gen.log 2>&1 || { echo "FAIL $(1) (generator)"; echo fail > $(BUILD)/test/$(1)/result; exit 1; }; fi
	@[ "$$$$(cat $(BUILD)/unit/$(call unit_build_name,$(2),$(3))/build.status 2>/dev/null)" = ok ] || \
		{ echo "FAIL $(1) (build)"; echo fail > $(BUILD)/test/$(1)/result; exit 1; }
	@cd $(BUILD)/test/$(1) && timeout 1500 $(abspath $(BUILD))/unit/$(call unit_build_name,$(2),$(3))/obj/V$(2) $(SIM_RUN_FLAGS) +outdir=. $(4) > sim.log 2>&1; \
		rc=$$$$?; echo $$$$(( $$$$(date +%s) - $$$$(cat start) )) > seconds; times > cpu; \
		if [ $$$$rc -eq 0 ] && grep -q '^TEST PASSED' sim.log && ! grep -q '%Error\|%Fatal\|Assertion failed' sim.log; \
		then echo "PASS $(1)"; echo pass > result; else echo "FAIL $(1) (rc $$$$rc, see $(BUILD)/test/$(1)/sim.log)"; echo fail > result; fi
endef

include $(sort $(wildcard dv/unit/*/test.mk))
include dv/tb/test.mk
include formal/formal.mk
include mk/coverage.mk
include mk/ci.mk

# TEST SUMMARY
# A known issue that fails is reported but does not fail the run; every other failure does.
test:
	@rm -rf $(BUILD)/test/*/result
	@$(MAKE) --no-print-directory -k -j $(JOBS) $(addprefix test-,$(TESTS)) || true
	@$(MAKE) --no-print-directory test-summary

test-summary:
	@pass=0; fail=0; known=0; bad=""; \
	for t in $(TESTS); do \
		r=$$(cat $(BUILD)/test/$$t/result 2>/dev/null || echo missing); \
		if [ "$$r" = pass ]; then pass=$$((pass+1)); \
		elif echo " $(KNOWN_FAIL) " | grep -q " $$t "; then known=$$((known+1)); echo "known issue: $$t"; \
		else fail=$$((fail+1)); bad="$$bad $$t"; fi; \
	done; \
	echo "known issues failing: $$known"; \
	[ -z "$$bad" ] || echo "failed:$$bad"; \
	echo "$$pass passed, $$fail failed"; \
	[ $$fail -eq 0 ] && [ $$pass -gt 0 ]

# LINT
lint:
	@mkdir -p $(BUILD)/lint
	$(VERILATOR) --lint-only -Wall -Wno-fatal -f $(HUB_F) lint/verilator.vlt --top-module $(HUB_TOP) \
		> $(BUILD)/lint/verilator.log 2>&1; rc=$$?; cat $(BUILD)/lint/verilator.log | grep -v '^-' | head -100; \
		[ $$rc -eq 0 ] && ! grep -q '^%Warning\|^%Error' $(BUILD)/lint/verilator.log
	$(SLANG) -f $(HUB_F) --top $(HUB_TOP) -Weverything $(SLANG_WAIVERS) > $(BUILD)/lint/slang.log 2>&1; rc=$$?; \
		tail -40 $(BUILD)/lint/slang.log; [ $$rc -eq 0 ] && grep -q 'Build succeeded: 0 errors, 0 warnings' $(BUILD)/lint/slang.log

SLANG_WAIVERS := $(shell sed -e 's/\#.*//' lint/slang.waivers)

# MUTANTS
# Every unit's share of the mutant table runs against its own unit test.
mutants:
	JOBS=$(JOBS) BUILD=$(BUILD) $(if $(TESTS_DIR),TESTS_DIR=$(TESTS_DIR)) dv/mutants/run.sh

# Equivalence proofs of the surviving mutants listed in dv/mutants/eqy.
mutants-eqy:
	BUILD=$(BUILD) dv/mutants/eqy/prove.sh

clean:
	rm -rf $(BUILD)
