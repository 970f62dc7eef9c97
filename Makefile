# Sarangi-PKA build and test entry points.

SHELL       := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c
BUILD       ?= build
VERILATOR   ?= verilator
SLANG       ?= slang

include tools/tools.mk

TESTS :=
include $(sort $(filter-out dv/coverage/rules.mk,$(wildcard dv/*/rules.mk)))
include $(sort $(wildcard formal/*/rules.mk))
include dv/coverage/rules.mk
include mutants/rules.mk

# CI
# The targets of CI run side by side under one make, each timed apart with its log in build/ci.
# Every target runs to its end, and ci fails once all have ended if any of them failed. The
# slowest steps of the run, from the time files beside their logs, go to build/ci/steps.txt.
# On few processors the targets share them in this order, so the suite, whose steps fill any
# processor left over, starts first beside the proofs, whose longest task is the longest step.
CI_TARGETS := test formal mutants lint elab coverage
CI_DIR     := $(BUILD)/ci

.PHONY: ci ci-targets
ci: $(addprefix ci-run-,$(CI_TARGETS))
	@cat $(foreach target,$(CI_TARGETS),$(CI_DIR)/$(target).txt) > $(CI_DIR)/summary.txt
	@echo "ci: targets ended"; cat $(CI_DIR)/summary.txt
	@python3 dv/coverage/steps.py $(BUILD) --top 40 > $(CI_DIR)/steps.txt \
	  || echo "ci: the table of steps is incomplete ($(CI_DIR)/steps.txt)"
	@head -21 $(CI_DIR)/steps.txt
	@! grep -q ' failed ' $(CI_DIR)/summary.txt \
	  || { echo "ci: failed targets above (logs in $(CI_DIR))"; exit 1; }
	@echo "ci: $(CI_TARGETS) passed"

ci-targets:
	@echo $(CI_TARGETS)

# Coverage merges the Verilator runs that the tests made, so it starts once they have ended.
ci-run-coverage: ci-run-test

ci-run-%: FORCE
	@mkdir -p $(CI_DIR); rm -f $(CI_DIR)/$*.txt; result=passed; \
	  /usr/bin/time -f '%e %U %S' -o $(CI_DIR)/$*.time $(MAKE) --no-print-directory $* \
	    > $(CI_DIR)/$*.log 2>&1 || result=failed; \
	  read -r wall user system < <(tail -1 $(CI_DIR)/$*.time); \
	  printf '%-8s %-7s wall %6.0f s  processor %7.0f s\n' $* $$result $$wall \
	    $$(awk "BEGIN { print $$user + $$system }") | tee $(CI_DIR)/$*.txt; \
	  test $$result = passed || tail -40 $(CI_DIR)/$*.log

# Tests that are known to fail stay in the suite. They run beside the others, their outcome is
# printed, and they do not stop the run. Each one has a line in the known-issues list of
# README.md, and beside its list the message of its failed checks (KNOWN_MESSAGE_<target>, a
# regular expression), their number (KNOWN_CHECKS_<target>) and the simulator's log
# (KNOWN_LOG_<target>). The rule is given in the test plan (Known failures).
KNOWN_FAILING := $(TOP_KNOWN_FAILING) $(KEYGEN_KNOWN_FAILING) $(SCHED_KNOWN_FAILING)

# Of the performance runs on the default build, the flooding run fits the time of CI and runs
# with the tests. The signature rate and fairness runs take over twice as long and stay separate
# targets (Test plan, section CI).
TESTS += perf-flood

# The longest steps of the suite are started first, so that on few processors it ends on short
# steps. The list follows their single-processor times (Test plan, section CI).
TEST_FIRST = $(COV_BUILD)/top.built test-top-small-ecc_mixed test-top-small-ecc_import perf-flood \
  test-top-small-ecc_sign_p256 test-top-small-ecc_verify_p256 test-top-small-ecc_part_reset \
  test-core $(COV_BUILD)/qmgr.built test-top-small-ecc_x25519 test-core-ecc \
  test-top-one-ecc_nonce_p256 test-top-default-crt

# The libraries and cases that the first steps read are made before the .WAIT. Make comes back to
# a step whose inputs are still being made only after it has walked the whole tree of the suite,
# so without the .WAIT the steps of TEST_FIRST would start behind most others.
TEST_INPUTS = $(TOP_TLM_LIB).so $(TOP_FIXTURES) $(TOP_ECC_FIXTURES) $(TOP_PERF_FIXTURES) \
  $(MODEL_LIB) $(MODEL_SHARED) $(CORE_TB_BUILD)/cases_ci.txt $(COV_CORE_CASES) \
  $(CORE_ECC_BUILD)/cases_ci.txt $(COV_CORE_ECC_CASES)

.PHONY: test
test: $(TEST_INPUTS) .WAIT $(TEST_FIRST) $(filter-out $(KNOWN_FAILING),$(TESTS)) \
  $(addprefix known-failing-,$(KNOWN_FAILING))
	@echo "test: $(words $(filter-out $(KNOWN_FAILING),$(TESTS))) test targets passed, \
	  $(words $(KNOWN_FAILING)) known failures failed as listed"

known-failing-%: FORCE
	@mkdir -p $(BUILD)/known_failing; log=$(BUILD)/known_failing/$*.log; rm -f $(KNOWN_LOG_$*); \
	  if $(MAKE) --no-print-directory $* > $$log 2>&1; then \
	    echo "test: $* now passes, take it off the known-failing list"; exit 1; \
	  elif test -z "$(KNOWN_LOG_$*)" || ! test -s "$(KNOWN_LOG_$*)"; then \
	    tail -20 $$log; echo "test: $* left no log of its run"; exit 1; \
	  elif reason=$$(SIM_RUNTIME_MARK='$(SIM_RUNTIME_MARK)' $(PYTHON) dv/common/known_failure.py \
	    $(KNOWN_LOG_$*) "$(KNOWN_MESSAGE_$*)" "$(KNOWN_CHECKS_$*)" 2>&1); then \
	    echo "test: $* fails as listed in the known issues (log $(KNOWN_LOG_$*))"; \
	  else echo "test: $* $$reason (log $(KNOWN_LOG_$*))"; exit 1; fi

# BUILDS
# Each shipped build is a value of srg_pkg::srg_cfg_t given to srg_top as CFG: cores, processing
# elements, partitions, operand bits, key slots and AXI windows. The tools take it as a 192-bit
# literal, and lint checks that each row equals the constant named beside it.
BUILDS            := default layout min half_bits two_pe
BUILD_CFG_default   := 4 8 8 4096 512 4
BUILD_CFG_layout    := 1 8 2 4096 512 4
BUILD_CFG_min       := 1 2 2 2048 512 4
BUILD_CFG_half_bits := 4 8 8 2048 512 4
BUILD_CFG_two_pe    := 4 2 8 4096 512 4
BUILD_NAME_default   := SRG_DEFAULT_CFG
BUILD_NAME_layout    := SRG_LAYOUT_CFG
BUILD_NAME_min       := SRG_MIN_CFG
BUILD_NAME_half_bits := SRG_HALF_BITS_CFG
BUILD_NAME_two_pe    := SRG_TWO_PE_CFG

cfg_literal = 192'h$(shell printf '%08x_%08x_%08x_%08x_%08x_%08x' $(BUILD_CFG_$(1)))

# FILE LISTS
# A list may name other lists with -f. Its flat form has every file once, in order of first use,
# as the synthesis script and the stricter readers need. A missing list or file stops the build.
list_words = $(if $(wildcard $(1)),$(shell sed -e 's,//.*,,' \
  -e 's,^[[:space:]]*-f[[:space:]]*,-f:,' $(1)),missing-list:$(1))
expand_list = $(foreach word,$(call list_words,$(1)),$(if $(filter -f:%,$(word)),$(call \
  expand_list,$(patsubst -f:%,%,$(word))),$(word)))
unique = $(if $(1),$(firstword $(1)) $(call unique,$(filter-out $(firstword $(1)),$(1))))
flat_files = $(call unique,$(foreach list,$(1),$(call expand_list,$(list))))

SRAM_MODELS = $(call flat_files,rtl/sram_models.f)

# $(call write_list,LISTS,OUT,FILTER-OUT)
define write_list
	@mkdir -p $(dir $(2))
	@for file in $(call flat_files,$(1)); do \
	  test -f "$$file" || { echo "$(1): $$file is missing" >&2; exit 1; }; \
	done
	@printf '%s\n' $(filter-out $(3),$(call flat_files,$(1))) > $(2)
endef

.PHONY: FORCE
FORCE:

# Files made on the way to a target are kept, and each is made where make first reaches it.
# .SECONDARY is not used, because under it make puts off a missing file until a target needs it
# and does not keep to .WAIT.
.NOTINTERMEDIATE:

$(BUILD)/lists/%.f: FORCE
	$(call write_list,rtl/$*.f,$@,)

$(BUILD)/lists/%.elab.f: FORCE
	$(call write_list,rtl/$*.f,$@,$(SRAM_MODELS))

# LINT
# Verilator and slang read each build of the top, and each unit list on its own so that a unit
# is clean before it reaches the top. Waivers and their reasons are in lint/.
VERILATOR_LINT := $(VERILATOR) --quiet --lint-only -Wall lint/verilator.vlt
SLANG_LINT     := $(SLANG) -q -f lint/slang.f

# unit, list and tops
LINT_UNITS        := common mmul core qmgr regs shared divstep keygen
LINT_LIST_common  := common
LINT_TOPS_common  := srg_ram_sp srg_ram_1r1w srg_fifo srg_frame
LINT_LIST_mmul    := core/mmul
LINT_TOPS_mmul    := srg_mmul
LINT_LIST_core    := core/core
LINT_TOPS_core    := srg_core
LINT_LIST_qmgr    := host/qmgr
LINT_TOPS_qmgr    := srg_qmgr
LINT_LIST_regs    := regs
LINT_TOPS_regs    := srg_regs srg_charge_count
LINT_LIST_shared  := shared
LINT_TOPS_shared  := srg_sched srg_keystore srg_entropy srg_guard
LINT_LIST_divstep := keygen/divstep
LINT_TOPS_divstep := srg_keygen_divstep
LINT_LIST_keygen  := keygen/keygen
LINT_TOPS_keygen  := srg_keygen

# Each tool reads a unit list once per RAM mapping, with every top of the list at once. Every
# unit reads the macro models too, so that its RAMs are linted in both mappings. Verilator is
# given no top, so it takes every module that nothing instantiates for one, the listed tops among
# them, and its warning that there are several is off.
lint-unit-%: $(BUILD)/lint/%.f
	@test -n "$(LINT_TOPS_$*)" || { echo "lint: unit $* lists no top" >&2; exit 1; }
	$(VERILATOR_LINT) -Wno-MULTITOP -f $<
	$(VERILATOR_LINT) -Wno-MULTITOP -DSRG_SRAM_MACROS -f $<
	$(SLANG_LINT) -f $< $(addprefix --top ,$(LINT_TOPS_$*))
	$(SLANG_LINT) -DSRG_SRAM_MACROS -f $< $(addprefix --top ,$(LINT_TOPS_$*))

$(BUILD)/lint/%.f: FORCE
	$(call write_list,rtl/common.f rtl/sram_models.f rtl/$(LINT_LIST_$*).f,$@,)

lint-build-%: $(BUILD)/lists/srg_top.f
	$(SLANG) -q lint/build_check.sv -f $< --top build_check \
	  "-GCFG=$(call cfg_literal,$*)" -GNAMED=srg_pkg::$(BUILD_NAME_$*)
	$(VERILATOR_LINT) -f $< --top-module srg_top "-GCFG=$(call cfg_literal,$*)"
	$(VERILATOR_LINT) -DSRG_SRAM_MACROS -f $< --top-module srg_top "-GCFG=$(call cfg_literal,$*)"
	$(SLANG_LINT) -f $< --top srg_top "-GCFG=$(call cfg_literal,$*)"
	$(SLANG_LINT) -DSRG_SRAM_MACROS -f $< --top srg_top "-GCFG=$(call cfg_literal,$*)"

.PHONY: lint
lint: check-rom $(addprefix lint-unit-,$(LINT_UNITS)) $(addprefix lint-build-,$(BUILDS))
	@echo "lint: $(words $(LINT_UNITS)) unit lists and $(words $(BUILDS)) builds clean"

# GENERATED TABLES
# The sequencer's program table is generated from its assembler source. `make rom` rewrites it, and
# lint fails when the committed table differs from what the source gives.
ROM_FILE := rtl/core/srg_expseq_rom.sv
ROM_GEN  := rtl/core/gen/expseq_asm.py

.PHONY: rom check-rom
rom:
	python3 $(ROM_GEN) > $(ROM_FILE)
	verible-verilog-format --inplace $(ROM_FILE)

check-rom:
	mkdir -p $(BUILD)/rom
	python3 $(ROM_GEN) > $(BUILD)/rom/$(notdir $(ROM_FILE))
	verible-verilog-format --inplace $(BUILD)/rom/$(notdir $(ROM_FILE))
	diff -q $(ROM_FILE) $(BUILD)/rom/$(notdir $(ROM_FILE))

# ELABORATION
# Synthesis reads the whole design of each build with the RAMs on macros, which stay black boxes.
elab-%: $(BUILD)/lists/srg_top.elab.f
	$(call elab_check,srg_top,$<,$(call cfg_literal,$*),$(SRAM_MODELS),$(BUILD)/elab_$*.log)

.PHONY: elab
elab: $(addprefix elab-,$(BUILDS))
	@echo "elab: $(words $(BUILDS)) builds read by synthesis with no latch, loop or bad net"

# FULL SYNTHESIS
# The default build with its RAMs on macros, timed at the slow corner against the constraints that
# the layout reads too.
# The summary also lists the worst endpoints inside the units with the thinnest margins.
MACRO_MODELS = $(filter %_bist.sv %_c2.sv,$(SRAM_MODELS))
SRAM_MACROS  = $(basename $(notdir $(MACRO_MODELS)))
SYNTH_UNITS := u_regs u_qmgr u_keystore u_cores.g_core?0?.u_core.u_expseq

# Synthesis spends every spare picosecond on area, so a met clock says nothing of the margin. The
# full build is therefore synthesized with 0.5 ns of setup margin taken from every path, which
# covers the 0.1 ns by which the estimate moves from one change to the next and leaves room for
# layout. The layout build is synthesized without it. At the default effort the full build misses
# the margin by up to 0.4 ns on paths from the cores' RAM macros, so it is synthesized at high
# effort, which takes about three times as long.
.PHONY: synth
synth: SYNTH_MARGIN = 0.5
synth: SYNTH_EFFORT = high
synth: $(BUILD)/lists/srg_top.elab.f
	$(call synth_top,srg_top,$<,syn/srg_top.sdc,$(BUILD)/synth/top,$(call \
	  cfg_literal,default),$(SRAM_MACROS),$(SYNTH_UNITS))

# LAYOUT
# The layout build (one core, two partitions) is synthesized against the same constraints as the
# default build and taken through the stock flow on IHP SG13G2 to routing (pnr-layout). It is laid
# out whole and holds every unit of the design at the default build's sizes (4,096-bit operands).
# The summary is printed and kept in build/pnr/summary.txt. The layout fails unless every net is
# routed and its wires join every pin, no router DRC violation is left, every supply pin is on its
# net and reaches the grid, the clock is 96 MHz, the constraint check finds no port without a
# minimum or maximum delay and no untimed endpoint, and no setup or hold slack is negative at either
# corner, at the ports also when taken against our registers' clock tree ends instead of the
# reference pins. It also fails when a checked line is missing or a result line is repeated, and
# on a slack beyond the period, which means that no path was timed. `make pnr` then runs the
# sign-off checks of the layout in turn (pnr-checks) and fails on the first that fails.
PNR_DIR     := $(BUILD)/pnr
PNR_CFG      = $(call cfg_literal,layout)
PNR_NETLIST := $(PNR_DIR)/synth/srg_top.v
PNR_STAGES  := $(PNR_DIR)/synth/stages
PNR_ROUTED  := $(PNR_DIR)/routed.v
PNR_RESULTS  = $(abspath $(PNR_DIR))/flow/results/ihp-sg13g2/srg_top/base
PNR_STAGE   ?= route
PNR_REPORT  ?= 5_route
PNR_KEEP     = -o $(PNR_RESULTS)/1_2_yosys.v -o $(PNR_RESULTS)/1_2_yosys.sdc

# The file list is written on every call, so it is an order-only prerequisite here. Otherwise
# every call would synthesize again.
# A netlist whose synthesis check failed is removed, so the next call synthesizes again.
$(PNR_NETLIST): $(call flat_files,rtl/srg_top.f) syn/srg_top.sdc | $(BUILD)/lists/srg_top.elab.f
	rm -rf $@ $(PNR_STAGES)
	( $(call synth_top,srg_top,$|,syn/srg_top.sdc,$(PNR_DIR)/synth,$(PNR_CFG),$(SRAM_MACROS),$(strip \
	  $(SYNTH_UNITS)),$(PNR_STAGES)) ) || { rm -f $@; exit 1; }

.PHONY: pnr pnr-layout pnr-flow pnr-report pnr-equiv pnr-checks
pnr: pnr-layout
	$(MAKE) --no-print-directory pnr-checks

pnr-layout: $(PNR_NETLIST)
	rm -rf $(PNR_DIR)/flow $(PNR_ROUTED) $(PNR_DIR)/summary.txt $(PNR_DIR)/equiv $(BUILD)/gate
	$(call pnr_flow,pnr/config.mk,$<,$(PNR_DIR)/flow,$(PNR_STAGE))
	$(MAKE) --no-print-directory pnr-report

pnr-flow: $(PNR_NETLIST)
	$(call pnr_flow,pnr/config.mk,$<,$(PNR_DIR)/flow,$(PNR_KEEP) $(PNR_STAGE))

# The report step also writes the routed netlist that pnr-equiv proves against the RTL.
pnr-report:
	rm -f $(PNR_DIR)/summary.txt
	$(call pnr_flow,pnr/config.mk,$(PNR_NETLIST),$(PNR_DIR)/flow,$(PNR_KEEP) run \
	  RUN_SCRIPT=$(abspath pnr/report.tcl) RUN_LOG_NAME_STEM=pnr_report \
	  PNR_REPORT_STAGE=$(PNR_REPORT) PNR_SUMMARY=$(abspath $(PNR_DIR))/summary.txt \
	  PNR_NETLIST_OUT=$(abspath $(PNR_ROUTED))) > /dev/null
	python3 pnr/check_summary.py $(PNR_DIR)/summary.txt

# The routed netlist is proved against the synthesized one, and that against the RTL. The target
# fails unless both proofs end with a pass.
pnr-equiv: $(BUILD)/lists/srg_top.elab.f
	$(call equiv_top,$(PNR_DIR)/equiv,srg_top,$<,$(PNR_CFG),$(PNR_NETLIST),$(PNR_ROUTED),$(PNR_STAGES),$(MACRO_MODELS))

# Sign-off of a finished layout: the routed netlist proved equal to the RTL, and the top-level gate
# test and the reset check on the synthesized and on the routed netlist, each in a folder of its
# own below build/gate. The checks start only from a layout whose summary passes and whose flow
# read the synthesized netlist that is there now, and the netlist is never synthesized again
# between them.
pnr-checks:
	python3 pnr/check_summary.py $(PNR_DIR)/summary.txt > /dev/null
	test -s $(PNR_ROUTED) || { echo "pnr-checks: no $(PNR_ROUTED), make pnr-layout first"; exit 1; }
	cmp -s $(PNR_NETLIST) $(PNR_RESULTS)/1_2_yosys.v \
	  || { echo "pnr-checks: $(PNR_NETLIST) is not the netlist of the layout"; exit 1; }
	$(MAKE) --no-print-directory pnr-equiv
	$(MAKE) --no-print-directory -o $(PNR_NETLIST) pnr-gate pnr-reset-check \
	  GATE_NETLIST=$(PNR_NETLIST) GATE_DIR=$(BUILD)/gate/synth
	$(MAKE) --no-print-directory -o $(PNR_NETLIST) pnr-gate pnr-reset-check \
	  GATE_NETLIST=$(PNR_ROUTED) GATE_DIR=$(BUILD)/gate/routed
	@echo "pnr: layout met, routed netlist proved equal to the RTL, gate test and reset check passed on the synthesized and the routed netlist"

# The routed layout is finished by the flow, which writes the final DEF and merges the macros'
# GDS into the design's with KLayout. The PDK's KLayout DRC deck then runs on the merged GDS in its
# deep (hierarchical) mode, without the density rules, because the layout has no metal fill. Its
# 37 rule tables run in one process and its extra rules in a second one after it, each on
# DRC_THREADS threads. Every process reads the whole GDS and derives all of its layers before its
# first rule, which takes about 15 GB at the layout build, so the two never run side by side and
# the tables are not split into a process each. DRC_FLAGS can add options of the tables' run, such
# as a choice of tables. The target fails on any violation, when either process fails and when a
# result database is missing.
PNR_GDS      = $(PNR_RESULTS)/6_final.gds
DRC_DIR     := $(PNR_DIR)/drc
DRC_THREADS ?= 2
DRC_HOME     = $(PDK_ROOT)/ihp-sg13g2/libs.tech/klayout/tech/drc
DRC_FLAGS   ?=

.PHONY: pnr-gds pnr-drc
pnr-gds:
	$(call pnr_flow,pnr/config.mk,$(PNR_NETLIST),$(PNR_DIR)/flow,$(PNR_KEEP) finish)

pnr-drc:
	rm -rf $(DRC_DIR); mkdir -p $(DRC_DIR)/tables
	test -s $(PNR_GDS) || { echo "pnr-drc: no $(PNR_GDS), make pnr-gds first"; exit 1; }
	tables=0; extra=0; \
	  python3 $(DRC_HOME)/run_drc.py --path=$(PNR_GDS) --topcell=srg_top \
	    --run_dir=$(abspath $(DRC_DIR))/tables --run_mode=deep --mp=1 --density_thr=$(DRC_THREADS) \
	    --no_density --disable_extra_rules $(DRC_FLAGS) > $(DRC_DIR)/tables.log 2>&1 || tables=$$?; \
	  klayout -b -r $(DRC_HOME)/rule_decks/sg13g2_maximal.drc -rd input=$(PNR_GDS) -rd topcell=srg_top \
	    -rd report=$(abspath $(DRC_DIR))/extra.lyrdb -rd log=$(abspath $(DRC_DIR))/extra_rules.log \
	    -rd threads=$(DRC_THREADS) -rd run_mode=deep -rd no_recommended=false \
	    > $(DRC_DIR)/extra.log 2>&1 || extra=$$?; \
	  reports=$$(find $(DRC_DIR) -name '*.lyrdb'); \
	  [[ -s $(DRC_DIR)/extra.lyrdb && -n $$(find $(DRC_DIR)/tables -name '*.lyrdb') ]] || { \
	    tail -20 $(DRC_DIR)/tables.log $(DRC_DIR)/extra.log; echo "pnr-drc: no result database"; exit 1; }; \
	  violations=$$(cat $$reports | grep -c '<item>' || true); \
	  echo "pnr-drc: $$violations violations, tables exit $$tables, extra rules exit $$extra"; \
	  [[ $$violations == 0 && $$tables == 0 && $$extra == 0 ]]

# GATE LEVEL
# The routed netlist runs with the cell models of the PDK and the macro models, from unknown
# register values: reset values, a few register accesses and one public RSA_MODEXP whose result
# Python computes. GATE_NETLIST picks another netlist of the layout build, such as the synthesized
# one, and GATE_DIR another folder. pnr-checks runs both netlists.
GATE_DIR     ?= $(BUILD)/gate
GATE_NETLIST ?= $(PNR_ROUTED)
GATE_SEED    ?= 1
CELL_DIR      = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell
CELL_MODELS   = $(CELL_DIR)/verilog/sg13g2_udp.v $(CELL_DIR)/verilog/sg13g2_stdcell.v
MACRO_LIBERTY = $(foreach macro,$(SRAM_MACROS),$(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/lib/$(macro)_slow_1p08V_125C.lib)

.PHONY: pnr-gate pnr-gate-rtl pnr-reset-check
pnr-gate: $(GATE_NETLIST)
	@mkdir -p $(GATE_DIR)
	python3 dv/gate/gate_case.py $(GATE_DIR)/case.txt --seed $(GATE_SEED)
	printf '%s\n' rtl/common/srg_pkg.sv $(SRAM_MODELS) $(CELL_MODELS) $(abspath $(GATE_NETLIST)) \
	  dv/gate/tb_gate.sv > $(GATE_DIR)/files.f
	$(call sim_run,$(GATE_DIR)/files.f,tb_gate,$(GATE_SEED),$(SIM_GATE_FLAGS) \
	  +define+GATE_NETLIST +case=$(GATE_DIR)/case.txt) > $(GATE_DIR)/gate.log 2>&1 \
	  || { tail -30 $(GATE_DIR)/gate.log; echo "pnr-gate: failed"; exit 1; }
	grep '^gate: ' $(GATE_DIR)/gate.log
	grep -q '^gate: [1-9][0-9]* passed, 0 failed$$' $(GATE_DIR)/gate.log

# The same testbench on the RTL of the layout build, which checks the testbench itself.
pnr-gate-rtl:
	@mkdir -p $(GATE_DIR)
	python3 dv/gate/gate_case.py $(GATE_DIR)/case.txt --seed $(GATE_SEED)
	$(call sim_run,rtl/srg_top.f,tb_gate,$(GATE_SEED),dv/gate/tb_gate.sv +define+SRG_SRAM_MACROS \
	  +case=$(GATE_DIR)/case.txt) > $(GATE_DIR)/rtl.log 2>&1 \
	  || { tail -30 $(GATE_DIR)/rtl.log; echo "pnr-gate-rtl: failed"; exit 1; }
	grep '^gate: ' $(GATE_DIR)/rtl.log
	grep -q '^gate: [1-9][0-9]* passed, 0 failed$$' $(GATE_DIR)/rtl.log

# Before reset every input is held at zero for 0.5 ns, and some control output must then be
# unknown, so a simulator that starts the registers known fails the check. The netlist is then
# held in reset for 20 clock edges with every other input unknown, then released with the
# handshake inputs idle for 5,000 cycles. Every control output must be known at the end of
# reset and on every idle cycle. The outputs that carry data are listed with the output that
# qualifies each one, and such an output may be unknown only while its qualifier is low. The
# list is checked against the outputs of the netlist, and an output that the check cannot reach
# fails it.
RESET_DIR          := $(GATE_DIR)/reset
RESET_DATA_OUTPUTS := dv/gate/data_outputs.txt

pnr-reset-check: $(GATE_NETLIST) $(RESET_DATA_OUTPUTS)
	@mkdir -p $(RESET_DIR)
	python3 dv/gate/reset_outputs.py $< $(RESET_DATA_OUTPUTS) $(RESET_DIR)/reset_outputs.svh
	printf '%s\n' rtl/common/srg_pkg.sv $(SRAM_MODELS) $(CELL_MODELS) $(abspath $<) \
	  dv/gate/tb_reset.sv > $(RESET_DIR)/files.f
	$(call sim_run,$(RESET_DIR)/files.f,tb_reset,1,$(SIM_GATE_FLAGS) +define+GATE_NETLIST \
	  +incdir+$(abspath $(RESET_DIR))) > $(RESET_DIR)/sim.log 2>&1 \
	  || { tail -30 $(RESET_DIR)/sim.log; echo "pnr-reset-check: failed"; exit 1; }
	grep '^reset: ' $(RESET_DIR)/sim.log
	grep -q '^reset: [1-9][0-9]* control outputs, [0-9]* data outputs, [1-9][0-9]* checks each, 0 failed$$' \
	  $(RESET_DIR)/sim.log

# The registers that any output depends on and that are still unknown after 20 clock edges in
# reset, counted by synthesis with every other input unknown. The count includes registers behind
# data outputs, so it guides the search for an unknown control output and is no check.
RESET_CHECK_CYCLES ?= 20

.PHONY: pnr-reset-registers
pnr-reset-registers: $(GATE_NETLIST)
	@mkdir -p $(GATE_DIR)
	$(call reset_check,$<,srg_top,$(RESET_CHECK_CYCLES),$(CELL_DIR)/lib/sg13g2_stdcell_slow_1p08V_125C.lib,$(MACRO_LIBERTY),$(GATE_DIR)/reset_registers.txt) \
	  > $(GATE_DIR)/reset_registers.log 2>&1 || { tail -20 $(GATE_DIR)/reset_registers.log; exit 1; }
	@bits=$$(sed -n 1p $(GATE_DIR)/reset_registers.txt); registers=$$(sed -n 2p $(GATE_DIR)/reset_registers.txt); \
	  [[ $$bits =~ ^[0-9]+$$ && $$registers =~ ^[0-9]+$$ ]] \
	  || { echo "pnr-reset-registers: $(GATE_DIR)/reset_registers.txt unreadable"; exit 1; }; \
	  sed -n '3,$$p' $(GATE_DIR)/reset_registers.txt; \
	  echo "pnr-reset-registers: $$bits bits in $$registers registers behind outputs unknown after $(RESET_CHECK_CYCLES) cycles in reset"

# UNIT SYNTHESIS
# A unit alone against its own constraints in syn/, for its worst path before the top exists.
.PHONY: synth-mmul
synth-mmul:
	$(call synth_unit,srg_mmul,rtl/core/mmul.f,syn/srg_mmul.sdc,$(BUILD)/synth/mmul)

# The scheduler's job queue is over the flop limit, so the scheduler is synthesized on its macros
# like the full build. The summary lists the worst endpoints of its parts.
SCHED_SYNTH_UNITS := u_queue u_sub u_deficit u_ready u_pick u_done u_crt

.PHONY: synth-sched
synth-sched: $(BUILD)/lists/sched.elab.f
	$(call synth_top,srg_sched,$<,syn/srg_sched.sdc,$(BUILD)/synth/sched,$(call \
	  cfg_literal,default),$(SRAM_MACROS),$(SCHED_SYNTH_UNITS))

$(BUILD)/lists/sched.elab.f: FORCE
	$(call write_list,rtl/common.f rtl/shared.f,$@,$(SRAM_MODELS))

.PHONY: synth-divstep
synth-divstep:
	$(call synth_unit,srg_keygen_divstep,rtl/keygen/divstep.f,syn/srg_keygen_divstep.sdc,$(BUILD)/synth/divstep)

.PHONY: synth-eccseq
synth-eccseq:
	$(call synth_unit,srg_eccseq,rtl/core/eccseq.f,syn/srg_eccseq.sdc,$(BUILD)/synth/eccseq)

.PHONY: synth-keygen
synth-keygen: $(BUILD)/lists/keygen/keygen.f
	$(call synth_unit,srg_keygen,$<,syn/srg_keygen.sdc,$(BUILD)/synth/keygen)

# The key store and the queue manager hold RAMs over the flop limit, so they are synthesized on
# their macros like the full build. The queue manager's summary lists its parts' worst endpoints.
KEYSTORE_SYNTH_UNITS :=
QMGR_SYNTH_UNITS     := u_validate u_stage u_writer u_offer u_read

.PHONY: synth-keystore
synth-keystore: $(BUILD)/lists/keystore.elab.f
	$(call synth_top,srg_keystore,$<,syn/srg_keystore.sdc,$(BUILD)/synth/keystore,$(call \
	  cfg_literal,default),$(SRAM_MACROS),$(KEYSTORE_SYNTH_UNITS))

.PHONY: synth-qmgr
synth-qmgr: $(BUILD)/lists/qmgr.elab.f
	$(call synth_top,srg_qmgr,$<,syn/srg_qmgr.sdc,$(BUILD)/synth/qmgr,$(call \
	  cfg_literal,default),$(SRAM_MACROS),$(QMGR_SYNTH_UNITS))

# The split of the key store into units of its own moved no cycle at its ports. It is proved by
# taking the key store of the split's commit (EQUIV_KEYSTORE_SPLIT) and of the commit before it
# (EQUIV_KEYSTORE_REF) from git into the build folder, where each tree writes its own file list.
# The split key store is synthesized on its macros with the inner stages of synthesis, and its
# netlist is proved equal to the earlier RTL. The target fails unless the proof ends in a pass.
EQUIV_KEYSTORE_REF   ?= 527d1a5
EQUIV_KEYSTORE_SPLIT ?= ff9e4d6
EQUIV_KEYSTORE_DIR   := $(BUILD)/equiv/keystore

.PHONY: equiv-keystore-split
equiv-keystore-split:
	rm -rf $(EQUIV_KEYSTORE_DIR) && mkdir -p $(EQUIV_KEYSTORE_DIR)/ref $(EQUIV_KEYSTORE_DIR)/split
	git archive $(EQUIV_KEYSTORE_REF) | tar -x -C $(EQUIV_KEYSTORE_DIR)/ref
	git archive $(EQUIV_KEYSTORE_SPLIT) | tar -x -C $(EQUIV_KEYSTORE_DIR)/split
	for tree in ref split; do \
	  $(MAKE) --no-print-directory -C $(EQUIV_KEYSTORE_DIR)/$$tree BUILD=build \
	    build/lists/keystore.elab.f && \
	  sed "s,^,$(abspath $(EQUIV_KEYSTORE_DIR))/$$tree/," \
	    $(EQUIV_KEYSTORE_DIR)/$$tree/build/lists/keystore.elab.f > $(EQUIV_KEYSTORE_DIR)/$$tree.f \
	  || exit 1; done
	$(call synth_top,srg_keystore,$(EQUIV_KEYSTORE_DIR)/split.f,syn/srg_keystore.sdc,$(strip \
	  $(EQUIV_KEYSTORE_DIR))/synth,$(call cfg_literal,default),$(SRAM_MACROS),,$(strip \
	  $(EQUIV_KEYSTORE_DIR))/synth/stages)
	$(call equiv_unit,$(EQUIV_KEYSTORE_DIR)/proof,srg_keystore,$(EQUIV_KEYSTORE_DIR)/ref.f,$(call \
	  cfg_literal,default),$(EQUIV_KEYSTORE_DIR)/synth/srg_keystore.v,$(strip \
	  $(EQUIV_KEYSTORE_DIR)/synth/stages),$(MACRO_MODELS))

$(BUILD)/lists/keystore.elab.f: FORCE
	$(call write_list,rtl/common.f rtl/shared.f,$@,$(SRAM_MODELS))

$(BUILD)/lists/qmgr.elab.f: FORCE
	$(call write_list,rtl/common.f rtl/host/qmgr.f,$@,$(SRAM_MODELS))

# FORMAL PROOFS
# Each unit lists its tasks in FORMAL_TASKS_<unit>, and each task is one SymbiYosys run in its own
# folder under build/formal/<unit>. The report gives every task's mode, depth, result and wall
# time, and the target fails once all tasks have run if any task failed, was left undecided or
# ran past FORMAL_TIMEOUT seconds. Tasks run side by side under make -j.
SBY            ?= sby
FORMAL_UNITS   := sched qmgr keystore
FORMAL_TIMEOUT ?= 1200

# $(call formal_task,FOLDER,SBY_FILE,TASK,BUILD): one task, its report line added to times.txt
formal_task = mkdir -p $(4); start=$$(date +%s); rc=0; \
  (cd $(1) && timeout $(FORMAL_TIMEOUT) $(SBY) -f -d $(4)/$(3) $(2) $(3)) > $(4)/$(3).log 2>&1 \
    || rc=$$?; \
  result=passed; test $$rc -eq 0 || result=failed; test $$rc -ne 124 || result="timed out"; \
  status=$$(cut -d' ' -f1 $(4)/$(3)/status 2>/dev/null || echo none); \
  mode=$$(sed -n 's/^mode //p' $(4)/$(3)/config.sby 2>/dev/null || true); \
  depth=$$(sed -n 's/^depth //p' $(4)/$(3)/config.sby 2>/dev/null || true); \
  engine=$$(sed -n '/^\[engines\]/{n;p}' $(4)/$(3)/config.sby 2>/dev/null || true); \
  expect=$$(sed -n 's/^expect //p' $(4)/$(3)/config.sby 2>/dev/null || true); \
  case "$$mode $$engine $$expect" in \
    "prove abc pdr"*) kind="unbounded (PDR)";; \
    prove*) kind="unbounded (k-induction, depth $$depth)";; \
    *fail) kind="trace to a target, depth $$depth"; \
      test "$$status" != FAIL || status=REACHED;; \
    bmc*) kind="bounded, depth $$depth";; \
    cover*) kind="cover, depth $$depth";; \
    *) kind="mode not read";; esac; \
  printf '%-9s %-7s %-34s %-10s %-8s %5s s\n' $(notdir $(4)) $(3) "$$kind" "$$result" \
    "$$status" $$(( $$(date +%s) - start )) | tee -a $(4)/times.txt; \
  test "$$result" = passed || { grep -E "DONE|Assert failed|Unreached|ERROR" $(4)/$(3).log \
    | tail -5; exit 1; }

.PHONY: formal
formal:
	@mkdir -p $(BUILD)/formal; rm -f $(BUILD)/formal/*/times.txt
	@$(MAKE) --no-print-directory -k $(addprefix formal-,$(FORMAL_UNITS)) \
	  > $(BUILD)/formal/run.log 2>&1 || true
	@printf '%-9s %-7s %-34s %-10s %-8s %7s\n' unit task mode result status time
	@for unit in $(FORMAL_UNITS); do \
	  test -s $(BUILD)/formal/$$unit/times.txt \
	    || echo "$$unit    no task reported (log $(BUILD)/formal/run.log)"; \
	  cat $(BUILD)/formal/$$unit/times.txt 2>/dev/null; done | tee $(BUILD)/formal/report.txt
	@! grep -q -v ' passed ' $(BUILD)/formal/report.txt \
	  || { echo "formal: failed or undecided tasks above (logs in $(BUILD)/formal)"; exit 1; }
	@echo "formal: $$(wc -l < $(BUILD)/formal/report.txt) tasks passed"

# MUTANTS
# Deliberate one-line faults of the units listed in mutants/joined.txt, each run against its test.
# A survivor listed in mutants/proofs.tsv runs its proof (mutants/rules.mk). The target fails on
# a survivor that is neither proved nor waived, on more than two waivers, and on a row whose test
# did not build or ran past its time-out.
MUTANT_JOBS ?= $(shell echo $$(( $$(nproc) / 2 > 0 ? $$(nproc) / 2 : 1 )))

.PHONY: mutants
mutants:
	SIM_RUNTIME_MARK='$(SIM_RUNTIME_MARK)' python3 mutants/run.py --work $(abspath $(BUILD))/mutants \
	  --jobs $(MUTANT_JOBS) mutants/table.tsv

.PHONY: clean
clean:
	rm -rf $(BUILD)
