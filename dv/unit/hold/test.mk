$(eval $(call sim_test,hold,tb_hold,dv/unit/hold/tb.f,+cycles=60000,))
$(eval $(call sim_test,hold_longest,tb_hold,dv/unit/hold/tb.f,+cycles=60000 +mode=longest,))
$(eval $(call sim_test,hold_stopped,tb_hold,dv/unit/hold/tb.f,+cycles=60000 +mode=stopped,))

# OVERWRITE CAUGHT
# A reader pops again after the writer has lapped it, and the checker must fire at that pop.
# The run passes if the testbench finishes its stimulus with no error of its own, the first
# checker failure comes after the resume and names the overwritten pop, and the testbench saw
# overwritten data. The error limit is raised so that the run reaches the end of the stimulus.
HOLD_OVERRUN_RUN := $(BUILD)/test/hold_overrun
HOLD_UNIT := $(call unit_build_name,tb_hold,dv/unit/hold/tb.f)
TESTS += hold_overrun
UNIT_TESTS += hold_overrun

.PHONY: test-hold_overrun
test-hold_overrun: unit-build-$(HOLD_UNIT)
	@mkdir -p $(HOLD_OVERRUN_RUN)
	@rm -f $(HOLD_OVERRUN_RUN)/result
	@date +%s > $(HOLD_OVERRUN_RUN)/start
	@[ "$$(cat $(BUILD)/unit/$(HOLD_UNIT)/build.status 2>/dev/null)" = ok ] || \
		{ echo "FAIL hold_overrun (build)"; echo fail > $(HOLD_OVERRUN_RUN)/result; exit 1; }
	@cd $(HOLD_OVERRUN_RUN) && timeout 1500 $(abspath $(BUILD))/unit/$(HOLD_UNIT)/obj/Vtb_hold $(SIM_RUN_FLAGS) \
		+outdir=. +cycles=60000 +mode=overrun +verilator+error+limit+100000 > sim.log 2>&1; \
		echo $$(( $$(date +%s) - $$(cat start) )) > seconds; times > cpu; \
		if grep -q '^OVERRUN STIMULUS DONE: [1-9]' sim.log && ! grep -q '%Fatal\|tb_hold.fail' sim.log && \
			awk '/resumes its pops at sample/ { if (!resume) { resume = NR; sample = $$10; sub(",", "", sample) } } \
				/Assertion failed in .*u_checker/ && !fired { fired = NR; line = $$0 } \
				END { exit !(resume && fired > resume && index(line, "pops sample " sample " ")) }' sim.log; \
		then echo "PASS hold_overrun"; echo pass > result; \
		else echo "FAIL hold_overrun (see $(HOLD_OVERRUN_RUN)/sim.log)"; echo fail > result; fi
