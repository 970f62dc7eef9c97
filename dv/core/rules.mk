# CORE TESTBENCH
CORE_TB_BUILD    := $(BUILD)/core_tb
CORE_TB_FILES    := dv/core/core_tb.f
CORE_TB_TOP      := tb_srg_core
CORE_TB_SEED     := 1
CORE_TB_MODEL    := $(BUILD)/model/libsrgmodel
CORE_TB_DIRECTED := dv/tests/cases/core_public.txt
CORE_TB_SOURCES  := dv/core/tb_srg_core.sv $(CORE_TB_FILES) rtl/core/core.f
CORE_TB_PYTHON   ?= python3

CORE_TB_VERILATOR_FLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
  -Wno-MULTIDRIVEN --x-assign unique --x-initial unique -j 2

# The keys are drawn from the seed, so a failing case can be made again.
$(CORE_TB_BUILD)/cases_ci.txt: dv/core/fixtures.py $(CORE_TB_DIRECTED)
	@mkdir -p $(@D)
	$(CORE_TB_PYTHON) dv/core/fixtures.py $@ --seed $(CORE_TB_SEED) \
	  $(addprefix --directed ,$(CORE_TB_DIRECTED))

# The mutants run four signing keys beside the directed cases, which is enough to show each fault.
$(CORE_TB_BUILD)/cases_short.txt: dv/core/fixtures.py $(CORE_TB_DIRECTED)
	@mkdir -p $(@D)
	$(CORE_TB_PYTHON) dv/core/fixtures.py $@ --seed $(CORE_TB_SEED) --keys 4 \
	  $(addprefix --directed ,$(CORE_TB_DIRECTED))

$(CORE_TB_BUILD)/cases_full.txt: dv/core/fixtures.py
	@mkdir -p $(@D)
	$(CORE_TB_PYTHON) dv/core/fixtures.py $@ --seed $(CORE_TB_SEED) --sizes 2048,4096 \
	  --crt-sizes 2048,4096 --keys 2 --full

# $(call core_tb_sim,CASES,LOG)
core_tb_sim = $(call sim_run,$(CORE_TB_FILES),$(CORE_TB_TOP),$(CORE_TB_SEED),$(SIM_DPI_LIB) \
  $(CORE_TB_MODEL) +cases=$(1)) > $(2) 2>&1 \
  || { grep -av '^\s*Time:' $(2) | tail -40; exit 1; }; \
  grep -ah "core cycles\|passed" $(2); grep -aq "^core: [0-9]* passed, 0 failed" $(2)

.PHONY: test-core test-core-sim test-core-short test-core-full test-core-verilator
test-core-sim: $(CORE_TB_MODEL).so $(CORE_TB_BUILD)/cases_ci.txt $(CORE_TB_SOURCES)
	@$(call core_tb_sim,$(CORE_TB_BUILD)/cases_ci.txt,$(CORE_TB_BUILD)/sim.log)

test-core-short: $(CORE_TB_MODEL).so $(CORE_TB_BUILD)/cases_short.txt $(CORE_TB_SOURCES)
	@$(call core_tb_sim,$(CORE_TB_BUILD)/cases_short.txt,$(CORE_TB_BUILD)/sim_short.log)

# The long sizes take about 140 million cycles, which the simulator runs in about 18 minutes.
test-core-full: $(CORE_TB_MODEL).so $(CORE_TB_BUILD)/cases_full.txt $(CORE_TB_SOURCES)
	@start=$$(date +%s); \
	$(call core_tb_sim,$(CORE_TB_BUILD)/cases_full.txt,$(CORE_TB_BUILD)/sim_full.log); \
	echo "test-core-full: $$(( $$(date +%s) - start )) s"

# KEYS AT THE LONG SIZES
# Every key has its own import and one CRT signature, and every import and half of a size must
# take the cycles of the cost function. A size's keys are split into runs of their own, which
# make -j runs side by side. Each run must stay under the testbench's cycle limit of 400 million
# cycles, about 33 keys at 4,096 bits.
CORE_KEYS_SIZES     := 2048 4096
CORE_KEYS_2048      ?= 50
CORE_KEYS_4096      ?= 50
CORE_KEYS_RUNS_2048 ?= 1
CORE_KEYS_RUNS_4096 ?= 4
CORE_KEYS_BUILD     := $(CORE_TB_BUILD)/keys
CORE_KEYS_SHARDS    := $(foreach bits,$(CORE_KEYS_SIZES),$(addprefix $(bits)-,$(wordlist 1,$(strip \
  $(CORE_KEYS_RUNS_$(bits))),0 1 2 3 4 5 6 7 8 9)))

core_keys_bits  = $(word 1,$(subst -, ,$(1)))
core_keys_shard = $(word 2,$(subst -, ,$(1)))

.PHONY: test-core-keys-full $(addprefix test-core-keys-,$(CORE_KEYS_SHARDS))
$(addprefix test-core-keys-,$(CORE_KEYS_SHARDS)): test-core-keys-%: $(CORE_TB_MODEL).so $(CORE_TB_SOURCES)
	@mkdir -p $(CORE_KEYS_BUILD); rm -f $(CORE_KEYS_BUILD)/sim_$*.log; \
	  keys=$(CORE_KEYS_$(call core_keys_bits,$*)); runs=$(CORE_KEYS_RUNS_$(call core_keys_bits,$*)); \
	  each=$$(( (keys + runs - 1) / runs )); first=$$(( $(call core_keys_shard,$*) * each )); \
	  end=$$(( first + each < keys ? first + each : keys )); \
	  echo "test-core-keys-$*: keys $$first to $$(( end - 1 ))"; \
	  $(CORE_TB_PYTHON) dv/core/fixtures.py $(CORE_KEYS_BUILD)/cases_$*.txt --seed $(CORE_TB_SEED) \
	    --crt-sizes $(call core_keys_bits,$*) --key-range $$first:$$end
	@$(call core_tb_sim,$(CORE_KEYS_BUILD)/cases_$*.txt,$(CORE_KEYS_BUILD)/sim_$*.log)

test-core-keys-full: $(addprefix test-core-keys-,$(CORE_KEYS_SHARDS))
	@python3 dv/core/keys_summary.py $(foreach bits,$(CORE_KEYS_SIZES),--keys $(bits):$(CORE_KEYS_$(bits))) \
	  $(foreach shard,$(CORE_KEYS_SHARDS),$(CORE_KEYS_BUILD)/sim_$(shard).log) \
	  | tee $(CORE_KEYS_BUILD)/summary.txt

$(CORE_TB_BUILD)/verilator/Vtb: $(CORE_TB_MODEL).a $(CORE_TB_SOURCES) $(shell cat rtl/core/core.f 2>/dev/null)
	@mkdir -p $(@D)
	$(VERILATOR) $(CORE_TB_VERILATOR_FLAGS) -f $(CORE_TB_FILES) --top-module $(CORE_TB_TOP) \
	  $(abspath $(CORE_TB_MODEL).a) --Mdir $(@D) -o Vtb > $(@D)/build.log 2>&1 \
	  || { tail -40 $(@D)/build.log; exit 1; }

# Under Verilator the cores start from random register values, to show that reset alone sets
# them up.
test-core-verilator: $(CORE_TB_BUILD)/verilator/Vtb $(CORE_TB_BUILD)/cases_ci.txt
	$< +cases=$(CORE_TB_BUILD)/cases_ci.txt +verilator+seed+$(CORE_TB_SEED) \
	  +verilator+rand+reset+2 > $(CORE_TB_BUILD)/verilator.log 2>&1 \
	  || { tail -40 $(CORE_TB_BUILD)/verilator.log; exit 1; }
	@grep -ah "core cycles\|passed" $(CORE_TB_BUILD)/verilator.log

TESTS += test-core

# The coverage run of the core testbench checks its own cases too, so it runs with the tests
# rather than after them, and beside the run on the simulator.
test-core: test-core-sim verilator-core
