BNALU_BUILD := $(BUILD)/bnalu

.PHONY: test-bnalu
TESTS += test-bnalu

$(BNALU_BUILD)/vectors.hex: dv/bnalu/bnalu_model.py
	mkdir -p $(BNALU_BUILD)
	python3 dv/bnalu/bnalu_model.py --seed 1 --out $@

# The test is the run of the coverage build (dv/coverage/rules.mk), with assertions on.
test-bnalu: verilator-bnalu
