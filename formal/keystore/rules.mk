# Key store proofs at two cores and four slots: the ownership check of every core and shared
# access and the record claims by induction, the word model and zeroization to a bounded depth,
# and covers.

FORMAL_KEYSTORE_BUILD := $(abspath $(BUILD))/formal/keystore
FORMAL_TASKS_keystore := own data claim zero cover

.PHONY: formal-keystore $(addprefix formal-keystore-,$(FORMAL_TASKS_keystore))
formal-keystore: $(addprefix formal-keystore-,$(FORMAL_TASKS_keystore))

$(addprefix formal-keystore-,$(FORMAL_TASKS_keystore)): formal-keystore-%:
	@$(call formal_task,formal/keystore,keystore.sby,$*,$(FORMAL_KEYSTORE_BUILD))
