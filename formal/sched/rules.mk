# Scheduler proofs at two cores and three partitions: the service bound by induction, the
# deficit range and dispatch rules to a bounded depth, and covers that show both are exercised.

SBY ?= sby
FORMAL_SCHED_BUILD := $(abspath $(BUILD))/formal/sched

.PHONY: formal-sched
formal-sched:
	mkdir -p $(FORMAL_SCHED_BUILD)
	cd formal/sched && $(SBY) -f -d $(FORMAL_SCHED_BUILD)/bound sched.sby bound
	cd formal/sched && $(SBY) -f -d $(FORMAL_SCHED_BUILD)/cover sched.sby cover
	cd formal/sched && $(SBY) -f -d $(FORMAL_SCHED_BUILD)/bmc sched.sby bmc
