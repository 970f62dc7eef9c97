# Queue manager proofs at one core, two partitions, one window, rings of two to four entries and
# a quota of one or two, bounded in depth: exactly-once completion with both partitions active,
# window, write order and burst rules with one partition active at a quota of one, a trace to the
# first record on the ring, and covers.

FORMAL_QMGR_BUILD := $(abspath $(BUILD))/formal/qmgr
FORMAL_TASKS_qmgr := local once order reach cover

.PHONY: formal-qmgr $(addprefix formal-qmgr-,$(FORMAL_TASKS_qmgr))
formal-qmgr: $(addprefix formal-qmgr-,$(FORMAL_TASKS_qmgr))

$(addprefix formal-qmgr-,$(FORMAL_TASKS_qmgr)): formal-qmgr-%:
	@$(call formal_task,formal/qmgr,qmgr.sby,$*,$(FORMAL_QMGR_BUILD))
