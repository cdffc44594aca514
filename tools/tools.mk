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
	@printf '%s\n' rtl/jh_pkg.sv rtl/lib/jh_rst_sync.sv rtl/lib/jh_ram_sp.sv rtl/lib/jh_ram_1r1w.sv rtl/lib/jh_tag_shift.sv \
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

# LAYOUT
# make pnr takes each unit of PNR_UNITS, one after the other, through
# synthesis, the stock OpenROAD-flow-scripts on laypnr at both ASAP7 corners,
# a sign-off timing pass, an equivalence check of the routed netlist against
# the RTL, and a run of the routed netlist in Poppy from unknown state through
# reset with the platform's cell models. make pnr-unit PNR_UNIT=NAME runs one.
# A unit starts only with PNR_MIN_FREE_GB of memory available, and waits up
# to PNR_MEM_WAIT_S for it, because the machine is shared. The flow's own
# files are read where they lie, and every copy goes under $(PNR_DIR).
LAYPNR ?= laypnr
EQCHECK ?= eqcheck
PNR_UNITS ?= host tbg front plan demap report out acq hold chan select sob loops
PNR_UNIT ?= host
PNR_CORES ?= 2
PNR_MIN_FREE_GB ?= 8
PNR_MEM_WAIT_S ?= 1800
PNR_EQ_WALL_S ?= 1800
PNR_DIR := $(abspath $(BUILD))/pnr
PNR_CONFIG_DIR := $(CURDIR)/syn/pnr
PNR_UNIT_DIR := $(PNR_DIR)/$(PNR_UNIT)

# Each unit's file list and the parameters of its top (syn/pnr/units.mk).
-include syn/pnr/units.mk
PNR_LIST := $(or $(PNR_LIST_$(PNR_UNIT)),rtl/$(PNR_UNIT)/$(PNR_UNIT).f)
PNR_DEPS := $(wildcard $(basename $(PNR_LIST))_deps.f)
PNR_PARAMS := $(PNR_PARAMS_$(PNR_UNIT))
PNR_EQ_WALL := $(or $(PNR_EQ_WALL_S_$(PNR_UNIT)),$(PNR_EQ_WALL_S))
PNR_FLOW_RESULTS := $(PNR_UNIT_DIR)/flow/results/asap7/jh_$(PNR_UNIT)/base
PNR_LIBS_SS := $(addprefix $(FLOW_HOME)/platforms/asap7/lib/NLDM/,asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
	asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
	asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
	fakeram7_2048x39.lib fakeregfile_64x64.lib fakeregfile_32x46.lib)
PNR_CELL_MODELS := $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_*.v) \
	$(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
PNR_FLOW_ARGS := -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(PNR_CONFIG_DIR)/config.mk \
	PNR_UNIT=$(PNR_UNIT) PNR_CONFIG_DIR=$(PNR_CONFIG_DIR) WORK_HOME=$(PNR_UNIT_DIR)/flow \
	SYNTH_NETLIST_FILES=$(PNR_UNIT_DIR)/synth/jh_$(PNR_UNIT).v OPENROAD_EXE=$(shell command -v $(LAYPNR)) \
	NUM_CORES=$(PNR_CORES) -o $(PNR_FLOW_RESULTS)/1_2_yosys.v -o $(PNR_FLOW_RESULTS)/1_2_yosys.sdc

# Each stage leaves its exit code in NAME.rc and its wall time in NAME.time.
# $(1) stage name, $(2) command
define pnr_stage
	start=$$(date +%s); ( $(2) ) > $(PNR_UNIT_DIR)/$(1).log 2>&1; rc=$$?; \
	echo $$rc > $(PNR_UNIT_DIR)/$(1).rc; echo $$(( $$(date +%s) - start )) > $(PNR_UNIT_DIR)/$(1).time; \
	echo "$(PNR_UNIT) $(1): exit $$rc"
endef

.PHONY: pnr pnr-unit pnr-summary
pnr:
	@for unit in $(PNR_UNITS); do $(MAKE) --no-print-directory pnr-unit PNR_UNIT=$$unit; done
	@$(MAKE) --no-print-directory pnr-summary

pnr-summary:
	@$(PYTHON) syn/pnr/summary.py $(PNR_DIR) $(PNR_UNITS) > $(PNR_DIR)/summary.txt; rc=$$?; \
	cat $(PNR_DIR)/summary.txt; exit $$rc

pnr-unit:
	@[ -n "$$FLOW_HOME" ] || { echo "FLOW_HOME is not set"; exit 1; }
	@[ -f $(PNR_LIST) ] || { echo "no file list $(PNR_LIST)"; exit 1; }
	@waited=0; while free_gb=$$(awk '/MemAvailable/ {print int($$2 / 1048576)}' /proc/meminfo); \
		[ $$free_gb -lt $(PNR_MIN_FREE_GB) ]; do \
		if [ $$waited -ge $(PNR_MEM_WAIT_S) ]; then \
			echo "$(PNR_UNIT): only $$free_gb GB available after $$waited s, $(PNR_MIN_FREE_GB) needed; not started"; exit 1; fi; \
		sleep 30; waited=$$((waited + 30)); done
	@rm -rf $(PNR_UNIT_DIR); mkdir -p $(PNR_UNIT_DIR)/synth/stages $(PNR_FLOW_RESULTS) $(PNR_UNIT_DIR)/eq/in
	@printf '%s\n' rtl/jh_pkg.sv rtl/lib/jh_rst_sync.sv rtl/lib/jh_ram_sp.sv rtl/lib/jh_ram_1r1w.sv rtl/lib/jh_tag_shift.sv \
		$(if $(PNR_DEPS),'-F $(PNR_DEPS)') '-F $(PNR_LIST)' > $(PNR_UNIT_DIR)/files.f
	@echo '$(PNR_PARAMS)' > $(PNR_UNIT_DIR)/parameters.txt

	@# synthesis with the layout constraints
	@$(call pnr_stage,synth,TMPDIR=/tmp $(GATESYN) --run-record $(PNR_UNIT_DIR)/synth/run.json tools/synth.tcl \
		jh_$(PNR_UNIT) $(PNR_UNIT_DIR)/files.f $(PNR_CONFIG_DIR)/jh_unit.sdc $(PNR_UNIT_DIR)/synth $(PNR_CORES) \
		$(PNR_UNIT_DIR)/synth/stages '$(PNR_PARAMS)' && ! grep -q SDC-002 $(PNR_UNIT_DIR)/synth.log)

	@# layout, from the synthesized netlist
	@cp -p $(PNR_UNIT_DIR)/synth/jh_$(PNR_UNIT).v $(PNR_FLOW_RESULTS)/1_2_yosys.v
	@cp -p $(PNR_CONFIG_DIR)/jh_unit.sdc $(PNR_FLOW_RESULTS)/1_2_yosys.sdc
	@if [ "$$(cat $(PNR_UNIT_DIR)/synth.rc)" = 0 ]; then \
		$(call pnr_stage,flow,$(MAKE) --no-print-directory $(PNR_FLOW_ARGS) finish); fi

	@# sign-off timing at each corner, wiring and routing checks
	@if [ -s $(PNR_FLOW_RESULTS)/6_final.odb ]; then \
		$(call pnr_stage,signoff,cd $(PNR_UNIT_DIR) && PNR_RESULTS=$(PNR_FLOW_RESULTS) PNR_OUT=$(PNR_UNIT_DIR)/signoff.txt \
		PNR_CONFIG_DIR=$(PNR_CONFIG_DIR) $(LAYPNR) -exit $(PNR_CONFIG_DIR)/signoff.tcl); fi

	@# routed netlist against the RTL
	@if [ -s $(PNR_FLOW_RESULTS)/6_final.v ]; then \
		$(call pnr_stage,eq,TMPDIR=/tmp $(GATESYN) ref --top jh_$(PNR_UNIT) $(addprefix --lib ,$(PNR_LIBS_SS)) -D JH_ASAP7_MACROS \
		$(addprefix -G ,$(PNR_PARAMS)) -f $(PNR_UNIT_DIR)/files.f -o $(PNR_UNIT_DIR)/eq/in/ref.v && \
		cp $(PNR_FLOW_RESULTS)/6_final.v $(PNR_UNIT_DIR)/eq/in/net.v && cp -r $(PNR_UNIT_DIR)/synth/stages $(PNR_UNIT_DIR)/eq/in/ && \
		$(call pnr_eq_job,jh_$(PNR_UNIT)) > $(PNR_UNIT_DIR)/eq/job.yaml && \
		cd $(PNR_UNIT_DIR)/eq && $(EQCHECK) --config job.yaml); fi

	@# routed netlist from unknown state through reset
	@if [ -s $(PNR_FLOW_RESULTS)/6_final.v ]; then \
		$(call pnr_stage,gl,mkdir -p $(PNR_UNIT_DIR)/gl && cd $(PNR_UNIT_DIR)/gl && \
		$(PYTHON) $(CURDIR)/dv/gl/reset_tb.py $(PNR_FLOW_RESULTS)/6_final.v jh_$(PNR_UNIT) tb_gl_reset.sv && \
		timeout 1800 $(POPPY) sim tb_gl_reset.sv $(PNR_FLOW_RESULTS)/6_final.v $(PNR_CELL_MODELS) $(CURDIR)/dv/gl/fakeram7_2048x39.sv \
		$(CURDIR)/dv/gl/fakeregfile_64x64.sv $(CURDIR)/dv/gl/fakeregfile_32x46.sv --top tb_gl_reset --seed $(POPPY_SEED) -nospecify && grep -q '^TEST PASSED' $(PNR_UNIT_DIR)/gl.log); fi
	@$(PYTHON) syn/pnr/summary.py $(PNR_DIR) $(PNR_UNIT) | tail -n +2

# Job of the equivalence check: the routed netlist against the RTL as written
# by gatesyn ref, with the macros compared at their pins.
pnr_eq_job = printf '%s\n' "input_paths:" \
	"  - ['in/ref.v', 'in/ref.v.boxes']" "  - ['in/net.v', 'in/ref.v.boxes']" \
	"verilog_design1_top: '$(1)'" "verilog_design2_top: '$(1)'" \
	"liberty_files: [$(subst $(space),$(comma) ,$(strip $(foreach lib,$(PNR_LIBS_SS),'$(lib)')))]" \
	"mode: replace" "golden_x: free" "coarse_cells: true" "clock: ['clk']" "hints: ['in/stages']" \
	"report_json: 'report.json'" "log_file: 'eq.log'" "budget_wall_s: $(PNR_EQ_WALL)" "threads: $(PNR_CORES)"
comma := ,
empty :=
space := $(empty) $(empty)

# GATE-LEVEL TOP
# make gl-top synthesizes the top at the reduced size GL_TOP_PARAMETERS (one pipe of eight
# contexts) with the synthesis script, then runs case GL_TOP_CASE through the top-level testbench
# on that netlist in Poppy, from unknown state, with the platform's cell models, -nospecify and
# the macro models of dv/gl. The testbench is built with JH_TB_NETLIST, which leaves out its
# probes of inner signals, and without the bound checkers. It runs outside CI. Synthesis starts
# only with GL_TOP_MIN_FREE_GB of memory available and waits up to GL_TOP_MEM_WAIT_S for it.
GL_TOP_PARAMETERS ?= PIPES=1
GL_TOP_CASE ?= rate3
GL_TOP_THREADS ?= 4
GL_TOP_MIN_FREE_GB ?= 8
GL_TOP_MEM_WAIT_S ?= 1800
GL_TOP_TIMEOUT ?= 14400
GL_TOP_DIR := $(abspath $(BUILD))/gl_top
GL_TOP_NETLIST := $(GL_TOP_DIR)/synth/$(HUB_TOP).v
GL_TOP_RTL := $(shell find rtl -name '*.sv' -o -name '*.f' 2>/dev/null)
GL_TOP_CASE_DIR := $(CURDIR)/dv/tests/cases/$(GL_TOP_CASE)
GL_TOP_SIM_DIR := $(GL_TOP_DIR)/$(GL_TOP_CASE)

$(GL_TOP_NETLIST): $(GL_TOP_RTL) tools/synth.tcl $(SYNTH_SDC)
	@[ -n "$$FLOW_HOME" ] || { echo "FLOW_HOME is not set"; exit 1; }
	@waited=0; while free_gb=$$(awk '/MemAvailable/ {print int($$2 / 1048576)}' /proc/meminfo); \
		[ $$free_gb -lt $(GL_TOP_MIN_FREE_GB) ]; do \
		if [ $$waited -ge $(GL_TOP_MEM_WAIT_S) ]; then \
			echo "gl-top: only $$free_gb GB available after $$waited s, $(GL_TOP_MIN_FREE_GB) needed; not started"; exit 1; fi; \
		sleep 30; waited=$$((waited + 30)); done
	@rm -rf $(GL_TOP_DIR)/synth; mkdir -p $(GL_TOP_DIR)/synth
	@start=$$(date +%s); TMPDIR=/tmp $(GATESYN) --run-record $(GL_TOP_DIR)/synth/run.json tools/synth.tcl $(HUB_TOP) $(HUB_F) \
		$(SYNTH_SDC) $(GL_TOP_DIR)/synth $(GL_TOP_THREADS) '' $(GL_TOP_PARAMETERS) > $(GL_TOP_DIR)/synth/synth.log 2>&1; rc=$$?; \
	echo $$(( $$(date +%s) - start )) > $(GL_TOP_DIR)/synth/time; \
	if [ $$rc -ne 0 ]; then echo "FAIL gl-top: synthesis ended with $$rc, see $(GL_TOP_DIR)/synth/synth.log"; rm -f $@; exit 1; fi; \
	if grep -q 'SDC-002' $(GL_TOP_DIR)/synth/synth.log; then echo "FAIL gl-top: a constraint was not applied"; rm -f $@; exit 1; fi; \
	[ -s $(GL_TOP_DIR)/synth/results.txt ] || { echo "FAIL gl-top: no synthesis results"; rm -f $@; exit 1; }; \
	cat $(GL_TOP_DIR)/synth/results.txt; echo "synthesis wall time $$(cat $(GL_TOP_DIR)/synth/time) s"

.PHONY: gl-top gl-top-synth
gl-top-synth: $(GL_TOP_NETLIST)

gl-top: $(GL_TOP_NETLIST)
	@[ -f $(GL_TOP_CASE_DIR)/case.txt ] || { echo "FAIL gl-top: no case $(GL_TOP_CASE)"; exit 1; }
	@rm -rf $(GL_TOP_SIM_DIR); mkdir -p $(GL_TOP_SIM_DIR)
	@cd $(GL_TOP_SIM_DIR) && ln -s $(CURDIR)/rtl rtl && ln -s $(CURDIR)/dv dv && \
	start=$$(date +%s); timeout $(GL_TOP_TIMEOUT) $(POPPY) sim rtl/jh_pkg.sv -f dv/tb/tb.f -D JH_TB_NETLIST \
		$(GL_TOP_NETLIST) $(PNR_CELL_MODELS) $(wildcard dv/gl/*.sv) --timescale 1ns/1ps --top jh_tb \
		--seed $(POPPY_SEED) -nospecify +case=$(GL_TOP_CASE_DIR) > sim.log 2>&1; rc=$$?; \
	echo $$(( $$(date +%s) - start )) > time; \
	if [ $$rc -eq 0 ] && grep -q '^TEST PASSED' sim.log && ! grep -q 'Assertion failed\|^Error\|%Error' sim.log; \
	then echo "PASS gl-top $(GL_TOP_CASE) ($(GL_TOP_PARAMETERS)), simulation wall time $$(cat time) s"; \
	else echo "FAIL gl-top $(GL_TOP_CASE) (rc $$rc, see $(GL_TOP_SIM_DIR)/sim.log)"; exit 1; fi
