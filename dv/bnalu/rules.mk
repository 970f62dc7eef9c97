BNALU_BUILD := $(BUILD)/bnalu

.PHONY: test-bnalu
TESTS += test-bnalu

$(BNALU_BUILD)/vectors.hex: dv/bnalu/bnalu_model.py
	mkdir -p $(BNALU_BUILD)
	python3 dv/bnalu/bnalu_model.py --seed 1 --out $@

test-bnalu: $(BNALU_BUILD)/vectors.hex
	$(call sim_run,dv/bnalu/bnalu.f,tb_bnalu,1,+vectors=$(BNALU_BUILD)/vectors.hex) \
	  2>&1 | tee $(BNALU_BUILD)/sim.log
	grep -q "^bnalu: [0-9]* passed, 0 failed" $(BNALU_BUILD)/sim.log
