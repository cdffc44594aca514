# Commands of the synthesis, simulation and equivalence tools.
GATESYN ?= gatesyn
POPPY ?= poppy

.PHONY: elab
elab:
	@mkdir -p $(BUILD)/elab
	$(GATESYN) lint --top $(HUB_TOP) --rules chip --no-latches -f $(HUB_F) > $(BUILD)/elab/elab.log 2>&1; \
		rc=$$?; tail -30 $(BUILD)/elab/elab.log; exit $$rc

# SECOND SIMULATOR
# The top-level testbench on the committed cases and the channelizer testbench
# run in Poppy as a cross-check of the Verilator results. Poppy counts no
# coverage. A run named poppy_NAME in the known-issues list is reported but
# does not fail the target. Each run starts in its own folder, where the
# testbench writes its received records, with links to the sources because
# the file lists count from the top of the project.
POPPY_SEED ?= 1
POPPY_CASES ?= $(sort $(notdir $(patsubst %/case.txt,%,$(wildcard dv/tests/cases/*/case.txt))))
POPPY_DIR := $(BUILD)/poppy
POPPY_RUNS :=

# $(1) run name, $(2) top module, $(3) sources, $(4) run arguments, $(5) generator command or empty
define poppy_run
POPPY_RUNS += $(1)
.PHONY: sim-poppy-$(1)
sim-poppy-$(1):
	@rm -rf $(POPPY_DIR)/$(1); mkdir -p $(POPPY_DIR)/$(1)
	@if [ -n "$(5)" ]; then $(5) $(POPPY_DIR)/$(1) > $(POPPY_DIR)/$(1)/gen.log 2>&1 || { echo "FAIL poppy $(1) (generator)"; echo fail > $(POPPY_DIR)/$(1)/result; exit 0; }; fi; \
	cd $(POPPY_DIR)/$(1) && ln -s $(CURDIR)/rtl rtl && ln -s $(CURDIR)/dv dv && \
	timeout 1800 $(POPPY) sim $(3) --top $(2) --seed $(POPPY_SEED) $(4) > sim.log 2>&1; \
	rc=$$$$?; cd $(CURDIR); if [ $$$$rc -eq 0 ] && grep -q '^TEST PASSED' $(POPPY_DIR)/$(1)/sim.log; \
	then echo "PASS poppy $(1)"; echo pass > $(POPPY_DIR)/$(1)/result; \
	else echo "FAIL poppy $(1) (rc $$$$rc, see $(POPPY_DIR)/$(1)/sim.log)"; echo fail > $(POPPY_DIR)/$(1)/result; fi
endef

$(foreach c,$(POPPY_CASES),$(eval $(call poppy_run,$(c),jh_tb,-f $(HUB_F) $$(TB_CHECKER_ARGS) -f dv/tb/tb.f --timescale 1ns/1ps,+case=$(CURDIR)/dv/tests/cases/$(c),)))
$(eval $(call poppy_run,chan,tb_chan,-f dv/unit/chan/tb.f,+outdir=$(abspath $(POPPY_DIR))/chan,$(PYTHON) dv/unit/chan/gen.py))

.PHONY: sim-poppy
sim-poppy:
	@$(MAKE) --no-print-directory -k $(addprefix sim-poppy-,$(POPPY_RUNS)) || true
	@pass=0; fail=0; for r in $(POPPY_RUNS); do \
		if [ "$$(cat $(POPPY_DIR)/$$r/result 2>/dev/null)" = pass ]; then pass=$$((pass+1)); \
		elif echo " $(KNOWN_FAIL) " | grep -q " poppy_$$r "; then echo "known issue: poppy_$$r"; \
		else echo "failed: $$r"; fail=$$((fail+1)); fi; \
	done; echo "$$pass passed, $$fail failed in Poppy"; [ $$fail -eq 0 ] && [ $$pass -gt 0 ]

# SYNTHESIS
# The whole hub build at the slow corner of ASAP7, with the large arrays on
# the platform's memory macros. It runs outside CI.
SYNTH_DIR := $(BUILD)/synth
SYNTH_SDC := syn/jh_top.sdc
SYNTH_THREADS ?= $(JOBS)

.PHONY: synth
synth:
	@[ -n "$$FLOW_HOME" ] || { echo "FLOW_HOME is not set"; exit 1; }
	@rm -rf $(SYNTH_DIR); mkdir -p $(SYNTH_DIR)
	@TMPDIR=/tmp $(GATESYN) --run-record $(SYNTH_DIR)/run.json tools/synth.tcl $(HUB_TOP) $(HUB_F) $(SYNTH_SDC) \
		$(SYNTH_DIR) $(SYNTH_THREADS) > $(SYNTH_DIR)/synth.log 2>&1; rc=$$?; \
	grep 'FLOW-04[0-2]\|SDC-002\|ERROR' $(SYNTH_DIR)/synth.log; \
	if [ $$rc -ne 0 ]; then echo "FAIL: synthesis ended with $$rc, see $(SYNTH_DIR)/synth.log"; exit 1; fi; \
	if grep -q 'SDC-002' $(SYNTH_DIR)/synth.log; then echo "FAIL: a constraint was not applied"; exit 1; fi; \
	for f in results.txt cells.txt worst_slack.txt timing.txt $(HUB_TOP).v; do \
		[ -s $(SYNTH_DIR)/$$f ] || { echo "FAIL: $(SYNTH_DIR)/$$f is missing"; exit 1; }; \
	done; \
	cat $(SYNTH_DIR)/results.txt $(SYNTH_DIR)/worst_slack.txt

# SYNTHESIS OF ONE UNIT
# One unit's folder as the top (jh_$(SYNTH_UNIT)), with the same script, libraries and
# constraints, for quick timing passes. Its ports take the budgets of the top's ports. Files
# the unit takes from another unit's folder are listed in its own _deps.f, read first.
SYNTH_UNIT ?= out
SYNTH_UNIT_DIR := $(BUILD)/synth_$(SYNTH_UNIT)

.PHONY: synth-unit
synth-unit:
	@[ -n "$$FLOW_HOME" ] || { echo "FLOW_HOME is not set"; exit 1; }
	@[ -f rtl/$(SYNTH_UNIT)/$(SYNTH_UNIT).f ] || { echo "no file list rtl/$(SYNTH_UNIT)/$(SYNTH_UNIT).f"; exit 1; }
	@rm -rf $(SYNTH_UNIT_DIR); mkdir -p $(SYNTH_UNIT_DIR)
	@printf '%s\n' rtl/jh_pkg.sv rtl/lib/jh_rst_sync.sv rtl/lib/jh_ram_sp.sv rtl/lib/jh_ram_1r1w.sv \
		$(if $(wildcard rtl/$(SYNTH_UNIT)/$(SYNTH_UNIT)_deps.f),'-F rtl/$(SYNTH_UNIT)/$(SYNTH_UNIT)_deps.f') \
		'-F rtl/$(SYNTH_UNIT)/$(SYNTH_UNIT).f' > $(SYNTH_UNIT_DIR)/files.f
	@TMPDIR=/tmp $(GATESYN) --run-record $(SYNTH_UNIT_DIR)/run.json tools/synth.tcl jh_$(SYNTH_UNIT) \
		$(SYNTH_UNIT_DIR)/files.f $(SYNTH_SDC) $(SYNTH_UNIT_DIR) $(SYNTH_THREADS) > $(SYNTH_UNIT_DIR)/synth.log 2>&1; rc=$$?; \
	grep 'FLOW-04[0-2]\|SDC-002\|ERROR' $(SYNTH_UNIT_DIR)/synth.log; \
	if [ $$rc -ne 0 ]; then echo "FAIL: synthesis ended with $$rc, see $(SYNTH_UNIT_DIR)/synth.log"; exit 1; fi; \
	if grep -q 'SDC-002' $(SYNTH_UNIT_DIR)/synth.log; then echo "FAIL: a constraint was not applied"; exit 1; fi; \
	for f in results.txt worst_slack.txt timing.txt endpoints.txt jh_$(SYNTH_UNIT).v; do \
		[ -s $(SYNTH_UNIT_DIR)/$$f ] || { echo "FAIL: $(SYNTH_UNIT_DIR)/$$f is missing"; exit 1; }; \
	done; \
	cat $(SYNTH_UNIT_DIR)/results.txt $(SYNTH_UNIT_DIR)/worst_slack.txt
