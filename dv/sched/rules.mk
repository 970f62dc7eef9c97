# Scheduler and guard together, with stub cores, entropy and result port, on the default build
# and on the one-core build.

SCHED_BUILD := $(BUILD)/sched

# $(call sched_sim,FILES,LOG,COUNT[,ARGS])
sched_sim = mkdir -p $(SCHED_BUILD); \
  $(call sim_run,$(1),tb_sched,1,$(4)) > $(SCHED_BUILD)/$(2).log 2>&1 \
  || { tail -30 $(SCHED_BUILD)/$(2).log; exit 1; }; \
  grep "^sched: [0-9]* passed" $(SCHED_BUILD)/$(2).log; \
  grep -q "^sched: $(3) passed, 0 failed" $(SCHED_BUILD)/$(2).log

# The default build runs under Verilator (dv/coverage/rules.mk), the one-core build on the
# simulator.
.PHONY: test-sched test-sched-sim test-sched-default test-sched-one-core
TESTS += test-sched

test-sched: test-sched-one-core verilator-sched

test-sched-sim: test-sched-default test-sched-one-core

test-sched-default:
	@$(call sched_sim,dv/sched/sched.f,sim,18)

test-sched-one-core:
	@$(call sched_sim,dv/sched/sched_one_core.f,sim_one_core,4)

# Fairness with the weight-8 partition's jobs handed over one at a time. Its queue runs empty
# after each dispatch while it holds cores and has credit, and it gets 0.361 of the core cycles
# against its share of 0.533. It runs as a known failure.
.PHONY: test-sched-fair-staged
SCHED_KNOWN_FAILING := test-sched-fair-staged
KNOWN_MESSAGE_test-sched-fair-staged := a share is more than 5% from its weight's share
KNOWN_CHECKS_test-sched-fair-staged  := 1
KNOWN_LOG_test-sched-fair-staged     := $(SCHED_BUILD)/fair_staged.log
TESTS += $(SCHED_KNOWN_FAILING)

test-sched-fair-staged:
	@$(call sched_sim,dv/sched/sched.f,fair_staged,1,+test=fair_staged)

