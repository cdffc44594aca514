# TOP-LEVEL TESTBENCH
# The top is compiled once into $(BUILD)/tb and every case folder runs on that binary.
# TB_COVERAGE=1 builds a separate binary that writes coverage.dat into each run folder.
TB_COVERAGE ?=
TB_DIR := $(BUILD)/tb$(if $(TB_COVERAGE),_coverage)
TB_COVERAGE_FLAGS := $(if $(TB_COVERAGE),--coverage-line --coverage-user)
TB_BIN := $(TB_DIR)/obj/Vjh_tb
TB_STAMP := $(TB_DIR)/build.status
# Control checkers come from their own list if it exists, otherwise the testbench binds them.
TB_CHECKERS_F := $(wildcard dv/checkers/checkers.f)
TB_CONTROL_CHECKER := $(wildcard dv/checkers/jh_control_checker.sv)
TB_CHECKER_ARGS := $(if $(TB_CHECKERS_F),-F $(TB_CHECKERS_F),$(if $(TB_CONTROL_CHECKER),$(TB_CONTROL_CHECKER) dv/tb/jh_tb_bind.sv))
TB_SOURCES := $(shell find rtl dv/tb dv/checkers -name '*.sv' -o -name '*.svh' -o -name '*.f' 2>/dev/null)
TB_CASES := $(sort $(notdir $(patsubst %/case.txt,%,$(wildcard dv/tests/cases/*/case.txt))))
TB_RUN_FLAGS := $(SIM_RUN_FLAGS) +verilator+error+limit+200
TB_TIMEOUT ?= 600

# Cases too large to commit are written into the build folder by the case generator.
# A failing list names a case that the generator refuses, so the failure shows in the summary.
# The list takes 3 s of processor time, so it is made once and passed on to every sub-make
# (the pool, the mutant rows' copies) through the environment.
TB_CASE_GENERATOR ?= $(PYTHON) dv/tests/generate.py
ifeq ($(origin TB_GENERATED_CASES),undefined)
TB_GENERATED_CASES := $(if $(wildcard dv/tests/generate.py),$(shell $(TB_CASE_GENERATOR) --list-generated 2>/dev/null || echo case_list_failed))
endif
export TB_GENERATED_CASES

# The configuration upset of host_refresh forces the plan's operational copy of GUARD, the top
# GUARD_W bits of jh_cfg_plan_t above the 48-bit time offset.
TB_UPSET_TARGET := u_dut.u_plan_cfg_copy.copy_all_cfg[61:48]
TB_BUILD_CMD := $(VERILATOR) $(VERILATOR_SIM_FLAGS) -f $(HUB_F) $(TB_CHECKER_ARGS) -f dv/tb/tb.f \
	-DJH_TB_UPSET_TARGET=$(TB_UPSET_TARGET) \
	$(TB_COVERAGE_FLAGS) $(TB_BUILD_FLAGS) --timescale 1ns/1ps --top-module jh_tb -Mdir $(TB_DIR)/obj

# The command is kept in a file so that a change of file list or flags rebuilds the binary.
# The file is brought up to date while the makefile is read, because a prerequisite with a
# recipe held the build back in a parallel make until every later goal had taken a job slot.
TB_BUILD_CMD_FILE := $(shell mkdir -p $(TB_DIR) && { echo '$(TB_BUILD_CMD)' | cmp -s - $(TB_DIR)/build.cmd || \
	echo '$(TB_BUILD_CMD)' > $(TB_DIR)/build.cmd; } && echo $(TB_DIR)/build.cmd)

$(TB_STAMP): $(TB_SOURCES) $(filter %.vlt,$(VERILATOR_SIM_FLAGS)) $(TB_BUILD_CMD_FILE)
	@start=$$(date +%s); if $(TB_BUILD_CMD) > $(TB_DIR)/build.log 2>&1; \
		then echo ok > $@; else echo fail > $@; echo "testbench build failed, see $(TB_DIR)/build.log"; fi; \
		echo $$(( $$(date +%s) - start )) > $(TB_DIR)/seconds; times > $(TB_DIR)/cpu

.PHONY: tb-build
tb-build: $(TB_STAMP)
	@[ "$$(cat $(TB_STAMP))" = ok ]

# $(1) case name, $(2) case folder, $(3) generator command or empty, $(4) extra run arguments
define tb_case
TESTS += $(1)
.PHONY: test-$(1)
test-$(1): $(TB_STAMP)
	@mkdir -p $(BUILD)/test/$(1)
	@rm -f $(addprefix $(BUILD)/test/$(1)/,result records_out.txt packets_out.txt targets.log)
	@start=$$$$(date +%s); \
	if [ -n "$(3)" ]; then $(3) > $(BUILD)/test/$(1)/gen.log 2>&1 || { echo "FAIL $(1) (generator)"; echo fail > $(BUILD)/test/$(1)/result; exit 0; }; fi; \
	if [ "$$$$(cat $(TB_STAMP))" != ok ]; then echo "FAIL $(1) (build)"; echo fail > $(BUILD)/test/$(1)/result; exit 0; fi; \
	cd $(BUILD)/test/$(1) && timeout $(or $(TB_TIMEOUT_$(1)),$(TB_TIMEOUT)) $(abspath $(TB_BIN)) $(TB_RUN_FLAGS) +case=$(2) $(4) $(TB_RUN_ARGS_$(1)) > sim.log 2>&1; \
		rc=$$$$?; if [ $$$$rc -eq 0 ] && grep -q '^TEST PASSED' sim.log && ! grep -q '%Error\|%Fatal\|Assertion failed' sim.log; \
		then sim=pass; else sim=fail; fi; \
		targets=none; if [ -n '$(TB_TARGETS_$(1))' ]; then targets=pass; $(PYTHON) $(CURDIR)/dv/tb/summarize.py $(TB_TARGETS_$(1)) . $(2) \
		> targets.log 2>&1 || targets=fail; grep 'ratio\|TARGET' targets.log; fi; \
		echo $$$$(( $$$$(date +%s) - start )) > seconds; times > cpu; \
		if [ $$$$sim = pass ] && [ $$$$targets != fail ]; then echo "PASS $(1)"; echo pass > result; \
		else echo "FAIL $(1) (simulation $$$$sim rc $$$$rc, targets $$$$targets, see $(BUILD)/test/$(1))"; echo fail > result; fi
endef

# Targets of the requirements judged on a single run, as options of dv/tb/summarize.py
TB_TARGETS_accuracy := --modulation qpsk --ratio-at-most 1.25 --bound-at-most 2.0
# MER comes from the loops' output symbols against the transmitted ones, and the records' Es/N0
# reading is compared with the model's on its own.
TB_TARGETS_throughput := --modulation qpsk --mer-within 0.2 --esn0-within 0.2
TB_TARGETS_pipe_peak := --mer-within 0.2
TB_TARGETS_all_detect_64 := --mer-within 0.2
# The floor of the loops' symbols on noiseless bursts, every burst on its own
TB_TARGETS_symbol_floor := --mer-at-least 45
TB_TARGETS_symbol_floor_close := --mer-at-least 45
# The mean LLR of every bit position, signed by the sent bit, against the specification's max-log
# ratio with the channel's N0 on the symbols of an ideal receiver. At Es/N0 8 dB the decision-
# directed gain detector settles low, by our calculation over 400,000 symbols by 5.7% in amplitude
# for 16QAM (LLR means 0.92 of the ratio for b0 and b1, 0.94 for b2 and b3), 1.7% for 8PSK and 0.2%
# for QPSK. Acquisition's noise estimate over the preamble spreads by about 12% a burst, about 4.5%
# on the mean of eight bursts, and 0.85 to 1.15 leaves the settled detector about two such spreads
# of room. The margin is thin on these bursts: the signal model reads 0.853 to 0.897 of the ratio for
# 16QAM, because the noise estimates of its eight 16QAM bursts lie 6% above the channel's on average.
TB_TARGETS_llr_scale := --llr-scale-within 0.15
# The weak bursts beside a stronger carrier are judged against that carrier's leakage (neighbour.txt).
TB_TARGETS_hop_strong_16m := --neighbour
TB_TARGETS_hop_strong_2m := --neighbour
# The strong burst of the gain step lies near the loops' symbol floor, so its Es/N0 reading is
# judged against the Es/N0 of its own loop symbols (own_symbols.txt).
TB_TARGETS_agc_step_16m := --own-symbols
TB_TARGETS_agc_step_2m := --own-symbols
# The same targets for every modulation on its own (TARGETS BY MODULATION below)
MEASURE_MODULATIONS := qpsk 8psk 16qam
$(foreach m,$(MEASURE_MODULATIONS),$(foreach n,128 240 512 4096,\
	$(eval TB_TARGETS_accuracy_$(m)_$(n) := --modulation $(m) --ratio-at-most 1.25 --bound-at-most 2.0)))
$(foreach m,$(MEASURE_MODULATIONS),$(foreach n,128 4096,\
	$(eval TB_TARGETS_throughput_$(m)_$(n) := --modulation $(m) --mer-within 0.2 --esn0-within 0.2)))
TB_TARGETS_throughput_long := --modulation qpsk --mer-within 0.2 --esn0-within 0.2
# Back-to-back bursts drawn half a symbol off their ticks overlap, and the pulse of the next burst
# can decide a last 8PSK or 16QAM symbol wrongly, so the decisions are held to the model's.
$(foreach m,8psk 16qam,$(eval TB_TARGETS_throughput_$(m)_128 += --decisions-as-model))
# The cases of 4,096 symbols simulate about 180,000 to 360,000 cycles and may take longer than the
# usual wall-clock limit on a loaded machine, which would fail them on time alone.
$(foreach m,$(MEASURE_MODULATIONS),$(eval TB_TIMEOUT_accuracy_$(m)_4096 := 3600) \
	$(eval TB_TIMEOUT_throughput_$(m)_4096 := 3600))
# These cases take four to five minutes on an idle core and ran past the default limit when the
# machine carried more jobs than cores, which would fail them on time alone.
TB_TIMEOUT_drops_backpressure := 1800
TB_TIMEOUT_drops_dpreset := 1800
TB_TIMEOUT_symbol_floor := 1800
# The first matched-filter outputs of the context against the model's, with full filter history.
TB_TARGETS_edge_history_2m := --first-outputs 24
TB_RUN_ARGS_edge_history_2m := +select_dump=200

$(foreach c,$(TB_CASES),$(eval $(call tb_case,$(c),$(CURDIR)/dv/tests/cases/$(c),)))
$(foreach c,$(TB_GENERATED_CASES),$(eval $(call tb_case,$(c),$(abspath $(BUILD))/cases/$(c),$(TB_CASE_GENERATOR) --case $(c) --out $(abspath $(BUILD))/cases/$(c))))

# Backpressure variants rerun committed cases with other sink patterns.
# The record sink stays always ready where departures must stay exact.
TB_LLR_RANDOM_CASES := $(filter swap nofree,$(TB_CASES) $(TB_GENERATED_CASES))
TB_REC_RANDOM_CASES := $(filter rejects,$(TB_CASES))
$(foreach c,$(filter $(TB_CASES),$(TB_LLR_RANDOM_CASES)),$(eval $(call tb_case,$(c)_llr_random,$(CURDIR)/dv/tests/cases/$(c),,+sink=random +rec_sink=always)))
$(foreach c,$(filter $(TB_GENERATED_CASES),$(TB_LLR_RANDOM_CASES)),$(eval $(call tb_case,$(c)_llr_random,$(abspath $(BUILD))/cases/$(c)_llr_random,$(TB_CASE_GENERATOR) --case $(c) --out $(abspath $(BUILD))/cases/$(c)_llr_random,+sink=random +rec_sink=always)))
$(foreach c,$(TB_REC_RANDOM_CASES),$(eval $(call tb_case,$(c)_rec_random,$(CURDIR)/dv/tests/cases/$(c),,+rec_sink=random)))

# DETECTION TARGET
# The shards are ordinary cases; this test judges their records together against the target.
TB_DETECTION_SHARDS := $(filter detection_r% detection_empty_r%,$(TB_GENERATED_CASES))
TESTS += detection
# A judge runs no simulation of its own, so it leaves no coverage file.
TB_JUDGE_TESTS := detection
.PHONY: test-detection
test-detection: $(addprefix test-,$(TB_DETECTION_SHARDS))
	@mkdir -p $(BUILD)/test/detection
	@cd $(BUILD)/test/detection && $(PYTHON) $(CURDIR)/dv/tb/summarize.py --modulation qpsk \
		--detected-at-least 0.995 --false-under 0.001 \
		$(foreach c,$(TB_DETECTION_SHARDS),$(abspath $(BUILD))/test/$(c) $(abspath $(BUILD))/cases/$(c)) > targets.log 2>&1; \
		rc=$$?; cat targets.log; if [ $$rc -eq 0 ] && [ -n "$(TB_DETECTION_SHARDS)" ]; then echo "PASS detection"; echo pass > result; \
		else echo "FAIL detection (see $(BUILD)/test/detection/targets.log)"; echo fail > result; fi

# TARGETS BY MODULATION
# Every modulation is judged on its own cases. The throughput cases at 128 symbols and the 8PSK
# and 16QAM accuracy cases at 240 symbols run in the test list like their QPSK counterparts. The
# other lengths and the 8PSK and 16QAM detection shards take longer than CI can spend, so they
# leave the test list and run by the targets below, for example make test-accuracy-8psk.
MEASURE_ACCURACY_qpsk := $(filter accuracy_qpsk_128 accuracy accuracy_qpsk_512 accuracy_qpsk_4096,$(TB_GENERATED_CASES))
MEASURE_ACCURACY_8psk := $(filter accuracy_8psk_%,$(TB_GENERATED_CASES))
MEASURE_ACCURACY_16qam := $(filter accuracy_16qam_%,$(TB_GENERATED_CASES))
MEASURE_THROUGHPUT_qpsk := $(filter throughput throughput_long,$(TB_GENERATED_CASES))
MEASURE_THROUGHPUT_8psk := $(filter throughput_8psk_%,$(TB_GENERATED_CASES))
MEASURE_THROUGHPUT_16qam := $(filter throughput_16qam_%,$(TB_GENERATED_CASES))
MEASURE_DETECTION_8psk := $(filter detection_8psk_%,$(TB_GENERATED_CASES))
MEASURE_DETECTION_16qam := $(filter detection_16qam_%,$(TB_GENERATED_CASES))
MEASURE_FLOOR_WIDE := $(filter symbol_floor_wide_%,$(TB_GENERATED_CASES))
MEASURE_FLOOR_SEARCH := $(filter symbol_floor_search_%,$(TB_GENERATED_CASES))
TB_OUTSIDE_CI := $(filter accuracy_%_128 accuracy_%_512 accuracy_%_4096 throughput_%_4096,$(TB_GENERATED_CASES)) \
	$(MEASURE_DETECTION_8psk) $(MEASURE_DETECTION_16qam) $(MEASURE_FLOOR_WIDE) $(MEASURE_FLOOR_SEARCH) \
	$(filter tbg_full_scale_measures,$(TB_GENERATED_CASES))
TESTS := $(filter-out $(TB_OUTSIDE_CI),$(TESTS))

# $(1) group, $(2) its tests; the group fails if any of them did not pass
define measure_group
.PHONY: test-$(1)
test-$(1): $(addprefix test-,$(2))
	@bad=""; for t in $(2); do [ "$$$$(cat $(BUILD)/test/$$$$t/result 2>/dev/null)" = pass ] || bad="$$$$bad $$$$t"; done; \
	if [ -n "$(2)" ] && [ -z "$$$$bad" ]; then echo "PASS $(1)"; else echo "FAIL $(1):$$$$bad$(if $(2),, (no cases))"; exit 1; fi
endef

# $(1) modulation; the shards' records are judged together, as for QPSK above
define measure_detection
.PHONY: test-detection-$(1)
test-detection-$(1): $(addprefix test-,$(MEASURE_DETECTION_$(1)))
	@mkdir -p $(BUILD)/test/detection-$(1)
	@cd $(BUILD)/test/detection-$(1) && $(PYTHON) $(CURDIR)/dv/tb/summarize.py --modulation $(1) \
		--detected-at-least 0.995 --false-under 0.001 \
		$(foreach c,$(MEASURE_DETECTION_$(1)),$(abspath $(BUILD))/test/$(c) $(abspath $(BUILD))/cases/$(c)) > targets.log 2>&1; \
		rc=$$$$?; cat targets.log; if [ $$$$rc -eq 0 ] && [ -n "$(MEASURE_DETECTION_$(1))" ]; then \
		echo "PASS detection-$(1)"; echo pass > result; \
		else echo "FAIL detection-$(1) (see $(BUILD)/test/detection-$(1)/targets.log)"; echo fail > result; exit 1; fi
endef

$(foreach m,8psk 16qam,$(eval $(call measure_detection,$(m))))
$(foreach m,$(MEASURE_MODULATIONS),$(eval $(call measure_group,accuracy-$(m),$(MEASURE_ACCURACY_$(m)))))
$(foreach m,$(MEASURE_MODULATIONS),$(eval $(call measure_group,throughput-$(m),$(MEASURE_THROUGHPUT_$(m)))))
# The model's checks on the measurement cases outside the test list, which the model test leaves out
.PHONY: test-model-measure
test-model-measure:
	@mkdir -p $(BUILD)/test/model-measure
	@$(PYTHON) dv/model/check_model.py --cases-only --cases '$(TB_OUTSIDE_CI)' $(BUILD)/test/model-measure \
		> $(BUILD)/test/model-measure/check.log 2>&1; rc=$$?; head -1 $(BUILD)/test/model-measure/model_check.result; \
		if [ $$rc -eq 0 ]; then echo "PASS model-measure"; \
		else echo "FAIL model-measure (see $(BUILD)/test/model-measure/check.log)"; exit 1; fi

# SYMBOL FLOOR OVER THE WHOLE RANGE
# The wide shards draw noiseless QPSK bursts over the whole range of the floor, 1,344 of 128 to 768
# symbols in 84 shards and 160 of 768 to 4,096 symbols in 40 shards of their own, with other bursts
# on air two bins away or more. The search shards send the groups of dv/tests/cases/symbol_floor_search.txt,
# variants of the lowest bursts written round by round by dv/tests/floor_search.py. Both are outside
# CI. The shards are ordinary cases whose records and packets are checked as usual, run JOBS at a
# time; the target then judges the MER of all their bursts together and gives the figures by rate.
# A shard that did not pass fails it as well, because its bursts may be missing from the figures.
# $(1) name, $(2) shards
define floor_group
.PHONY: test-$(1)
test-$(1): $$(TB_STAMP)
	@$$(MAKE) --no-print-directory -k -j $$(JOBS) $$(addprefix test-,$(2)) || true
	@mkdir -p $$(BUILD)/test/$(1)
	@cd $$(BUILD)/test/$(1) && $$(PYTHON) $$(CURDIR)/dv/tb/summarize.py --mer-at-least 45 --by-rate \
		$$(foreach c,$(2),$$(abspath $$(BUILD))/test/$$(c) $$(abspath $$(BUILD))/cases/$$(c)) > targets.log 2>&1; \
		rc=$$$$?; grep -v '^mer frame' targets.log; bad=""; \
		for t in $(2); do [ "$$$$(cat $$(abspath $$(BUILD))/test/$$$$t/result 2>/dev/null)" = pass ] || bad="$$$$bad $$$$t"; done; \
		if [ $$$$rc -eq 0 ] && [ -z "$$$$bad" ] && [ -n "$(2)" ]; then echo "PASS $(1)"; echo pass > result; \
		else echo "FAIL $(1) (shards not passed:$$$${bad:- none}, see $$(BUILD)/test/$(1)/targets.log)"; \
		echo fail > result; exit 1; fi
endef

$(eval $(call floor_group,symbol_floor_wide,$(MEASURE_FLOOR_WIDE)))
$(eval $(call floor_group,symbol_floor_search,$(MEASURE_FLOOR_SEARCH)))

# Every measurement of the targets for every modulation, in and outside CI
.PHONY: test-measure
test-measure: $(foreach m,$(MEASURE_MODULATIONS),test-accuracy-$(m) test-throughput-$(m)) \
	test-detection test-detection-8psk test-detection-16qam test-model-measure test-symbol_floor_wide \
	test-symbol_floor_search test-symbol_floor_short test-llr_scale_wide

# STAGE FIGURES
# Outside the test list: one case run with the stage probe, then its MER stage by stage
# (dv/tests/measure_stages.py), for example make stages STAGE_CASE=hop_strong_16m. The figures
# are printed and kept in $(BUILD)/stages/<case>/stages.txt; the case's own checks are not judged.
STAGE_CASE ?= hop_strong_16m
STAGE_BINS ?= ffffffff
STAGE_DIR := $(BUILD)/stages/$(STAGE_CASE)
STAGE_CASE_DIR := $(if $(filter $(STAGE_CASE),$(TB_CASES)),$(CURDIR)/dv/tests/cases/$(STAGE_CASE),$(abspath $(STAGE_DIR))/case)

.PHONY: stages
stages: $(TB_STAMP)
	@[ "$$(cat $(TB_STAMP))" = ok ] || { echo "testbench build failed"; exit 1; }
	@rm -rf $(STAGE_DIR); mkdir -p $(STAGE_DIR)
	@$(if $(filter $(STAGE_CASE),$(TB_CASES)),true,$(TB_CASE_GENERATOR) --case $(STAGE_CASE) --out $(STAGE_CASE_DIR) > $(STAGE_DIR)/gen.log 2>&1)
	@cd $(STAGE_DIR) && timeout $(TB_TIMEOUT) $(abspath $(TB_BIN)) $(TB_RUN_FLAGS) +case=$(STAGE_CASE_DIR) \
		+stage_probe +stage_bins=$(STAGE_BINS) > sim.log 2>&1; grep '^TEST' sim.log || { echo "no result in $(STAGE_DIR)/sim.log"; exit 1; }
	@$(PYTHON) dv/tests/measure_stages.py $(STAGE_CASE) $(STAGE_DIR) > $(STAGE_DIR)/stages.txt
	@cat $(STAGE_DIR)/stages.txt

# LLR SCALE ON MORE BURSTS
# llr_scale on ten other seeds, judged together, with the split of each modulation's bursts into
# those that keep the carrier and those that lose it for part of the burst.
MEASURE_LLR_WIDE := $(filter llr_scale_wide_%,$(TB_GENERATED_CASES))
TB_OUTSIDE_CI += $(MEASURE_LLR_WIDE)
TESTS := $(filter-out $(MEASURE_LLR_WIDE),$(TESTS))

.PHONY: test-llr_scale_wide
test-llr_scale_wide: $(TB_STAMP)
	@$(MAKE) --no-print-directory -k -j $(JOBS) $(addprefix test-,$(MEASURE_LLR_WIDE)) || true
	@mkdir -p $(BUILD)/test/llr_scale_wide
	@cd $(BUILD)/test/llr_scale_wide && $(PYTHON) $(CURDIR)/dv/tb/summarize.py --llr-scale-within 0.15 \
		$(foreach c,$(MEASURE_LLR_WIDE),$(abspath $(BUILD))/test/$(c) $(abspath $(BUILD))/cases/$(c)) > targets.log 2>&1; \
		rc=$$?; grep '^llr\|TARGET' targets.log; bad=""; \
		for t in $(MEASURE_LLR_WIDE); do [ "$$(cat $(abspath $(BUILD))/test/$$t/result 2>/dev/null)" = pass ] || bad="$$bad $$t"; done; \
		if [ $$rc -eq 0 ] && [ -z "$$bad" ] && [ -n "$(MEASURE_LLR_WIDE)" ]; then echo "PASS llr_scale_wide"; echo pass > result; \
		else echo "FAIL llr_scale_wide (shards not passed:$${bad:- none}, see $(BUILD)/test/llr_scale_wide/targets.log)"; \
		echo fail > result; exit 1; fi

# SYMBOL FLOOR ON THE SHORTEST BURSTS
# Bursts of 128 to 160 symbols, where the floor is lowest, judged together as symbol_floor_wide is.
MEASURE_FLOOR_SHORT := $(filter symbol_floor_short_%,$(TB_GENERATED_CASES))
TB_OUTSIDE_CI += $(MEASURE_FLOOR_SHORT)
TESTS := $(filter-out $(MEASURE_FLOOR_SHORT),$(TESTS))

$(eval $(call floor_group,symbol_floor_short,$(MEASURE_FLOOR_SHORT)))
