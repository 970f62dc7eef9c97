# Management registers and partition pages, checked against the C register header.

REGS_BUILD := $(BUILD)/regs

.PHONY: test-regs
TESTS += test-regs

test-regs:
	mkdir -p $(REGS_BUILD)
	$(call sim_run,dv/regs/regs.f,tb_regs,1,dv/regs/regs_header.c) 2>&1 | tee $(REGS_BUILD)/default.log
	grep -q "^regs: [0-9]* passed, 0 failed" $(REGS_BUILD)/default.log
	$(call sim_run,dv/regs/regs.f,tb_regs,2,dv/regs/regs_header.c -DSMALL_CFG) 2>&1 \
	  | tee $(REGS_BUILD)/small.log
	grep -q "^regs: [0-9]* passed, 0 failed" $(REGS_BUILD)/small.log
