# Commands of the synthesis, simulation and equivalence tools.
GATESYN ?= gatesyn
POPPY ?= poppy

.PHONY: elab
elab:
	@mkdir -p $(BUILD)/elab
	$(GATESYN) lint --top $(HUB_TOP) --rules chip --no-latches -f $(HUB_F) > $(BUILD)/elab/elab.log 2>&1; \
		rc=$$?; tail -30 $(BUILD)/elab/elab.log; exit $$rc
