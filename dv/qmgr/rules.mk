QMGR_BUILD  := $(BUILD)/qmgr
QMGR_BUILDS := default layout min

.PHONY: test-qmgr
TESTS += test-qmgr

test-qmgr: $(addprefix test-qmgr-build-,$(QMGR_BUILDS))

test-qmgr-build-%:
	mkdir -p $(QMGR_BUILD)
	$(call sim_run,dv/qmgr/qmgr_tb.f,tb_qmgr,1,"-GCFG=$(call cfg_literal,$*)") 2>&1 \
	  | tee $(QMGR_BUILD)/sim_$*.log
	grep -q "^qmgr: PASS" $(QMGR_BUILD)/sim_$*.log

# The same testbench under Verilator, which also measures line and branch coverage.
.PHONY: test-qmgr-verilator
test-qmgr-verilator:
	mkdir -p $(QMGR_BUILD)
	$(VERILATOR) --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	  -f dv/qmgr/qmgr_tb.f --top-module tb_qmgr -Mdir $(QMGR_BUILD)/verilator -o tb_qmgr
	$(QMGR_BUILD)/verilator/tb_qmgr +verilator+seed+1 2>&1 | tee $(QMGR_BUILD)/verilator.log
	grep -q "^qmgr: PASS" $(QMGR_BUILD)/verilator.log
