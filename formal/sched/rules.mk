# Scheduler proofs at two cores and three partitions, with key-generation requests and sub-jobs:
# every property by induction, and covers that show the service bound, a debt, a deficit above its
# quantum, a request handed over, a second CRT half and two newly backlogged partitions beside a
# waiting sub-job are reached.

FORMAL_SCHED_BUILD := $(abspath $(BUILD))/formal/sched
FORMAL_TASKS_sched := prove cover

.PHONY: formal-sched $(addprefix formal-sched-,$(FORMAL_TASKS_sched))
formal-sched: $(addprefix formal-sched-,$(FORMAL_TASKS_sched))

$(addprefix formal-sched-,$(FORMAL_TASKS_sched)): formal-sched-%:
	@$(call formal_task,formal/sched,sched.sby,$*,$(FORMAL_SCHED_BUILD))
