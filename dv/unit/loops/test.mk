$(eval $(call sim_test,loops,tb_loops,dv/unit/loops/tb.f,+verilator+error+limit+1000 +reset_round +short +detector_errors,$(PYTHON) dv/unit/loops/gen.py --case mixed))
$(eval $(call sim_test,loops_quality,tb_loops,dv/unit/loops/tb.f,+verilator+error+limit+1000 +quality,$(PYTHON) dv/unit/loops/gen.py --case mixed))
$(eval $(call sim_test,loops_offset,tb_loops,dv/unit/loops/tb.f,+verilator+error+limit+1000 +offset_limit,$(PYTHON) dv/unit/loops/gen.py --case offset))
$(eval $(call sim_test,loops_peak,tb_loops,dv/unit/loops/tb.f,+verilator+error+limit+1000 +common_start,$(PYTHON) dv/unit/loops/gen.py --case peak))
$(eval $(call sim_test,loops_stage_edges,tb_loops,dv/unit/loops/tb.f,+verilator+error+limit+1000 +stage_edges,$(PYTHON) dv/unit/loops/gen.py --case stage_edges))
$(eval $(call sim_test,loops_stage_integral,tb_loops,dv/unit/loops/tb.f,+verilator+error+limit+1000 +carrier_terms,$(PYTHON) dv/unit/loops/gen_integral.py))
$(eval $(call sim_test,loops_floor,tb_loops,dv/unit/loops/tb.f,+verilator+error+limit+1000 +floor,$(PYTHON) dv/unit/loops/gen.py --case floor))
$(eval $(call sim_test,loops_floor_16qam,tb_loops,dv/unit/loops/tb.f,+verilator+error+limit+1000 +floor,$(PYTHON) dv/unit/loops/gen.py --case floor_16qam))
$(eval $(call sim_test,loops_floor_reset_rows,tb_loops,dv/unit/loops/tb.f,+verilator+error+limit+1000 +floor +reset_rows,$(PYTHON) dv/unit/loops/gen.py --case floor))
$(eval $(call sim_test,loops_timing_edges,tb_loops,dv/unit/loops/tb.f,+verilator+error+limit+1000 +timing_edges,$(PYTHON) dv/unit/loops/gen.py --case timing_edges))
$(eval $(call sim_test,loops_modulations,tb_loops,dv/unit/loops/tb.f,+verilator+error+limit+1000 +modulations +detector_errors,$(PYTHON) dv/unit/loops/gen.py --case modulations))
$(eval $(call sim_test,loops_strong_before,tb_loops,dv/unit/loops/tb.f,+verilator+error+limit+1000 +strong_before,$(PYTHON) dv/unit/loops/gen.py --case strong_before))
$(eval $(call sim_test,loops_classes,tb_loops,dv/unit/loops/tb.f,+verilator+error+limit+1000 +classes,$(PYTHON) dv/unit/loops/gen.py --case classes))
$(eval $(call sim_test,loops_gain_settle,tb_loops,dv/unit/loops/tb.f,+verilator+error+limit+1000 +gain_settle +reset_rows +detector_errors,$(PYTHON) dv/unit/loops/gen.py --case gain_settle))

# TIMING PATH MODEL
# The floor case runs again with its timing trace, and the model must match the trace bit for
# bit. The floor case's own MER limit fails there as a known issue, so the run counts once it
# reaches its summary, and the model's check decides.
LOOPS_TIMING_CASE ?= floor
LOOPS_TIMING_RUN := $(BUILD)/test/loops_timing_model
LOOPS_TIMING_UNIT := $(abspath $(BUILD))/unit/$(call unit_build_name,tb_loops,dv/unit/loops/tb.f)
TESTS += loops_timing_model
UNIT_TESTS += loops_timing_model
# Its simulation is the floor case, a known issue whose coverage is left out, so it adds none.
COVERAGE_RERUN_TESTS += loops_timing_model

.PHONY: test-loops_timing_model loops-timing-bisect
test-loops_timing_model: unit-build-$(call unit_build_name,tb_loops,dv/unit/loops/tb.f)
	@mkdir -p $(LOOPS_TIMING_RUN)
	@rm -f $(LOOPS_TIMING_RUN)/result $(LOOPS_TIMING_RUN)/timing.txt
	@date +%s > $(LOOPS_TIMING_RUN)/start
	@$(PYTHON) dv/unit/loops/gen.py --case $(LOOPS_TIMING_CASE) $(LOOPS_TIMING_RUN) > $(LOOPS_TIMING_RUN)/gen.log 2>&1 || \
		{ echo "FAIL loops_timing_model (generator)"; echo fail > $(LOOPS_TIMING_RUN)/result; exit 1; }
	@[ "$$(cat $(LOOPS_TIMING_UNIT)/build.status 2>/dev/null)" = ok ] || { echo "FAIL loops_timing_model (build)"; echo fail > $(LOOPS_TIMING_RUN)/result; exit 1; }
	@cd $(LOOPS_TIMING_RUN) && timeout 1500 $(LOOPS_TIMING_UNIT)/obj/Vtb_loops $(SIM_RUN_FLAGS) +outdir=. \
		+verilator+error+limit+1000 +floor +timing_trace > sim.log 2>&1; \
		if grep -q '^TEST PASSED\|TEST FAILED' sim.log && \
			$(PYTHON) $(CURDIR)/dv/unit/loops/timing_model.py . > model.log 2>&1; \
		then echo "PASS loops_timing_model"; echo pass > result; \
		else echo "FAIL loops_timing_model (see $(LOOPS_TIMING_RUN)/model.log)"; echo fail > result; fi; \
		echo $$(( $$(date +%s) - $$(cat start) )) > seconds; times > cpu

# lock point and MER with each rounding, truncation and table of the path made exact in turn, on
# the floor case or on LOOPS_TIMING_CASE=floor_16qam
loops-timing-bisect: test-loops_timing_model
	@$(PYTHON) dv/unit/loops/timing_model.py $(LOOPS_TIMING_RUN) --measure every | tee $(LOOPS_TIMING_RUN)/bisect.txt
