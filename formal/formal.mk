# FORMAL PROOFS
# Each proof runs its bounded check and its cover task; a failed, unreached or undecided task fails.
SBY ?= sby
FORMAL_PROOFS := context_once atomic_swap record_order

.PHONY: formal $(addprefix formal-,$(FORMAL_PROOFS))
formal: $(addprefix formal-,$(FORMAL_PROOFS)) formal-out_reader

$(addprefix formal-,$(FORMAL_PROOFS)): formal-%:
	@mkdir -p $(BUILD)/formal
	@cd formal/$* && $(SBY) -f --prefix $(abspath $(BUILD))/formal/$* $*.sby \
		> $(abspath $(BUILD))/formal/$*.log 2>&1; rc=$$?; \
		passed=$$(grep -c 'DONE (PASS' $(abspath $(BUILD))/formal/$*.log); \
		if [ $$rc -eq 0 ] && [ $$passed -eq 2 ]; then echo "PASS formal $*"; \
		else echo "FAIL formal $* (see $(BUILD)/formal/$*.log)"; exit 1; fi

# The soft-bit reader proof is unbounded, by induction, beside its cover task.
.PHONY: formal-out_reader
formal-out_reader:
	@mkdir -p $(BUILD)/formal
	@cd formal/out && $(SBY) -f --prefix $(abspath $(BUILD))/formal/out_reader out_reader.sby \
		> $(abspath $(BUILD))/formal/out_reader.log 2>&1; rc=$$?; \
		passed=$$(grep -c 'DONE (PASS' $(abspath $(BUILD))/formal/out_reader.log); \
		if [ $$rc -eq 0 ] && [ $$passed -eq 2 ]; then echo "PASS formal out_reader"; \
		else echo "FAIL formal out_reader (see $(BUILD)/formal/out_reader.log)"; exit 1; fi
