# Shared units: key store and entropy distribution.

KEYSTORE_BUILD := $(BUILD)/keystore

.PHONY: test-keystore
TESTS += test-keystore

test-keystore:
	mkdir -p $(KEYSTORE_BUILD)
	$(call sim_run,dv/keystore/keystore.f,tb_keystore,1,) 2>&1 | tee $(KEYSTORE_BUILD)/keystore.log
	grep -q "^keystore: [0-9]* passed, 0 failed" $(KEYSTORE_BUILD)/keystore.log
	$(call sim_run,dv/keystore/keystore.f,tb_keystore,2,-DSMALL_CFG) 2>&1 \
	  | tee $(KEYSTORE_BUILD)/keystore_small.log
	grep -q "^keystore: [0-9]* passed, 0 failed" $(KEYSTORE_BUILD)/keystore_small.log
	$(call sim_run,dv/keystore/keystore.f,tb_keystore,3,-f rtl/sram_models.f -DSRG_SRAM_MACROS) \
	  2>&1 | tee $(KEYSTORE_BUILD)/keystore_macros.log
	grep -q "^keystore: [0-9]* passed, 0 failed" $(KEYSTORE_BUILD)/keystore_macros.log
	$(call sim_run,dv/keystore/entropy.f,tb_entropy,1,) 2>&1 | tee $(KEYSTORE_BUILD)/entropy.log
	grep -q "^entropy: [0-9]* passed, 0 failed" $(KEYSTORE_BUILD)/entropy.log
	$(call sim_run,dv/keystore/entropy.f,tb_entropy,2,-DSMALL_CFG) 2>&1 \
	  | tee $(KEYSTORE_BUILD)/entropy_small.log
	grep -q "^entropy: [0-9]* passed, 0 failed" $(KEYSTORE_BUILD)/entropy_small.log
