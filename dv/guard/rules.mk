# Guard alone: slots, release order, hand-over entries and alarm causes.

GUARD_BUILD := $(BUILD)/guard

.PHONY: test-guard
TESTS += test-guard

test-guard:
	mkdir -p $(GUARD_BUILD)
	$(call sim_run,dv/guard/guard.f,tb_guard,1,) 2>&1 | tee $(GUARD_BUILD)/sim.log
	grep -q "^guard: [0-9]* passed, 0 failed" $(GUARD_BUILD)/sim.log
