# Key store proofs at two cores and four slots: the ownership check of every core and shared
# access and the record claims by induction, the word model and zeroization to a bounded depth,
# and covers.

FORMAL_KEYSTORE_BUILD := $(abspath $(BUILD))/formal/keystore

# $(call formal_task,FOLDER,SBY_FILE,TASK,BUILD): one task, its time on one line of times.txt
formal_task = start=$$(date +%s); \
  if (cd $(1) && $(SBY) -f -d $(4)/$(3) $(2) $(3) > $(4)/$(3).log 2>&1); then result=passed; \
  else result=failed; fi; \
  echo "$(notdir $(4)) $(3) $$result in $$(( $$(date +%s) - start )) s" | tee -a $(4)/times.txt; \
  test $$result = passed || { grep -E "DONE|Assert failed|Unreached|ERROR" $(4)/$(3).log | tail -5; exit 1; }

.PHONY: formal-keystore
formal-keystore:
	@mkdir -p $(FORMAL_KEYSTORE_BUILD); rm -f $(FORMAL_KEYSTORE_BUILD)/times.txt
	@$(call formal_task,formal/keystore,keystore.sby,own,$(FORMAL_KEYSTORE_BUILD))
	@$(call formal_task,formal/keystore,keystore.sby,data,$(FORMAL_KEYSTORE_BUILD))
	@$(call formal_task,formal/keystore,keystore.sby,claim,$(FORMAL_KEYSTORE_BUILD))
	@$(call formal_task,formal/keystore,keystore.sby,zero,$(FORMAL_KEYSTORE_BUILD))
	@$(call formal_task,formal/keystore,keystore.sby,cover,$(FORMAL_KEYSTORE_BUILD))
