# LINE AND BRANCH COVERAGE
# Every unit testbench and the top-level testbench are built under Verilator with line, branch
# and user coverage and run with their CI arguments from random register values. The data is
# merged and checked against the target of 90% of the RTL's lines and branches. A testbench that
# does not build or fails a run leaves a .failed file, and the check then fails.
# This file is read after every other rules file, so the variables of the units are known here.
COV_BUILD   := $(BUILD)/coverage
COV_TARGET  := 90
COV_SEED    := 1
COV_JOBS    ?= 2
# The top level's largest C++ file, one fork of its testbench, compiles for about 8 minutes. With
# eight units it is a unit of its own, and free processors take the rest beside it.
COV_JOBS_top ?= 8  # the longest build, split into as many compile units as jobs
COV_VERILATOR_FLAGS = --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -Wno-MULTIDRIVEN \
  --x-assign unique --x-initial unique --coverage-line --coverage-user \
  -CFLAGS -std=c++17 dv/coverage/coverage.vlt

# The runs of most benches are short beside their builds, so their C++ is compiled without
# optimisation. The core testbenches, the multiplier at two PEs and the top level run long enough
# to repay -O1.
COV_OPT       ?= OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O1
COV_OPT_LONG  ?= OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1
COV_LONG_RUNS ?= core core_ecc mmul2 top
cov_opt = $(if $(filter $(1),$(COV_LONG_RUNS)),$(COV_OPT_LONG),$(COV_OPT))

# Verilator's run-time library is the same C++ for every bench, so ccache compiles it once a run
# when it is installed. The bench's own files use precompiled headers, which ccache passes on.
COV_CCACHE := $(if $(shell command -v ccache),OBJCACHE=ccache)
COV_CCACHE_DIR = $(abspath $(BUILD))/ccache
COV_RUN_FLAGS = +verilator+seed+$(COV_SEED) +verilator+rand+reset+2

# cover points bound into the units that hold them
COV_SCHED_COVER    := dv/sched/sched_cover.sv
COV_QMGR_COVER     := dv/qmgr/qmgr_cover.sv
COV_KEYSTORE_COVER := dv/keystore/keystore_cover.sv
COV_ENTROPY_COVER  := dv/keystore/entropy_cover.sv
COV_ECC_COVER      := dv/core_ecc/eccseq_cover.sv

# name, file list, top, extra build arguments
COV_BENCHES := common common_macros mmul2 mmul8 bnalu core core_ecc qmgr regs keystore entropy \
  sched guard divstep keygen keygen_fetch top
COV_common        := dv/common/tb.f tb_common
COV_common_macros := dv/common/tb.f tb_common -DSRG_SRAM_MACROS
COV_mmul2     = dv/mmul/tb.f tb_srg_mmul +define+TB_NUM_PE=2 $(MMUL_DEFINES) $(abspath $(MODEL_LIB))
COV_mmul8     = dv/mmul/tb.f tb_srg_mmul +define+TB_NUM_PE=8 $(MMUL_DEFINES) $(abspath $(MODEL_LIB))
COV_bnalu    := dv/bnalu/bnalu.f tb_bnalu
COV_core      = dv/core/core_tb.f tb_srg_core $(COV_ECC_COVER) $(abspath $(MODEL_LIB))
# Verilator's gate optimisation is off for the queue manager, because it takes most of the
# bench's conversion time and does not speed up its run.
COV_qmgr     := dv/qmgr/qmgr_tb.f tb_qmgr $(COV_QMGR_COVER) -fno-gate
COV_regs     := dv/regs/regs.f tb_regs $(abspath dv/regs/regs_header.c)
COV_keystore := dv/keystore/keystore.f tb_keystore $(COV_KEYSTORE_COVER)
COV_entropy  := dv/keystore/entropy.f tb_entropy $(COV_ENTROPY_COVER)
COV_sched    := dv/sched/sched.f tb_sched $(COV_SCHED_COVER)
COV_guard    := dv/guard/guard.f tb_guard
COV_divstep   = $(DIVSTEP_FILES) $(DIVSTEP_TOP)
COV_core_ecc  = $(CORE_ECC_FILES) $(CORE_ECC_TOP) $(COV_ECC_COVER)
COV_keygen    = $(KEYGEN_BUILD)/keygen.f tb_keygen $(abspath $(KEYGEN_ECC).so) \
  -LDFLAGS -Wl,-rpath,$(abspath $(KEYGEN_BUILD))
COV_keygen_fetch := dv/keygen/keygen_fetch.f tb_keygen_fetch
COV_top       = dv/top/tb_top.f tb_top +define+TB_NO_LONG_TESTS $(COV_SCHED_COVER) \
  $(COV_QMGR_COVER) $(COV_KEYSTORE_COVER) $(COV_ENTROPY_COVER) $(COV_ECC_COVER) \
  $(abspath $(TOP_TLM_LIB).so) -LDFLAGS -Wl,-rpath,$(abspath $(TOP_BUILD))

# The top level is measured on the two-core build of the testbench, with the tests of the CI set
# that reach lines or cover points that no unit testbench reaches, and every reset test, because
# those give the partition resets against the job stages (Test plan, section Coverage). Its ECC,
# key-generation and performance tests are left out of this build, because their code takes
# longer to compile than the whole of the other builds and one P-256 signature runs for minutes.
# The reference model is linked as a library, because Verilator would compile its C files as C++.
COV_TOP_TESTS := unsupported modexp malformed cq_fail key_isolation overflow_quota charges \
  global_reset part_reset part_reset_crt reset_access reset_crt_in_flight part_reset_read \
  part_reset_write reset_stage_desc reset_stage_check reset_stage_stage reset_stage_read \
  reset_stage_ready reset_stage_zero reset_stage_end

# plusargs and the line each run must print
COV_RUNS_common        := pass
COV_RUNS_common_macros := pass
COV_RUNS_mmul2         := pass
COV_RUNS_mmul8         := pass
COV_RUNS_bnalu         := pass
COV_RUNS_core          := pass
COV_RUNS_qmgr          := pass
COV_RUNS_regs          := pass
COV_RUNS_keystore      := pass
COV_RUNS_entropy       := pass
COV_RUNS_sched         := pass
COV_RUNS_guard         := pass
COV_RUNS_divstep       := pass
COV_RUNS_core_ecc      := pass
COV_RUNS_keygen        := pass reset_in_steps
COV_RUNS_keygen_fetch  := pass
COV_RUNS_top           := $(COV_TOP_TESTS)
COV_ARGS_bnalu      = +vectors=$(abspath $(BNALU_BUILD)/vectors.hex)
COV_ARGS_core       = +cases=$(abspath $(COV_CORE_CASES))
COV_ARGS_divstep    = +cases=$(abspath $(DIVSTEP_CASES))
COV_ARGS_core_ecc   = +cases=$(abspath $(COV_CORE_ECC_CASES))
COV_ARGS_keygen     = +cases=$(abspath $(COV_KEYGEN_CASES)/$(1)) $(if $(filter-out pass,$(1)),+test=$(1))
COV_ARGS_top        = +test=$(1) +fixtures=$(abspath $(TOP_FIXTURES)) \
  +ecc_fixtures=$(abspath $(TOP_ECC_FIXTURES)) $(TOP_SIM_ARGS)
COV_PASS_common        := ^tb_common: PASS
COV_PASS_common_macros := ^tb_common: PASS
COV_PASS_mmul2         := passed, 0 failed
COV_PASS_mmul8         := passed, 0 failed
COV_PASS_bnalu         := ^bnalu: [0-9]* passed, 0 failed
COV_PASS_core          := ^core: [0-9]* passed, 0 failed
COV_PASS_qmgr          := ^qmgr: PASS
COV_PASS_regs          := ^regs: [0-9]* passed, 0 failed
COV_PASS_keystore      := ^keystore: [0-9]* passed, 0 failed
COV_PASS_entropy       := ^entropy: [0-9]* passed, 0 failed
COV_PASS_sched         := ^sched: [0-9]* passed, 0 failed
COV_PASS_guard         := ^guard: [0-9]* passed, 0 failed
COV_PASS_divstep       := ^divstep: [0-9]* passed, 0 failed
COV_PASS_core_ecc      := ^core_ecc: [0-9]* jobs, [0-9]* passed, 0 failed
COV_PASS_keygen        := ^keygen: [0-9]* passed, 0 failed
COV_PASS_keygen_fetch  := ^keygen fetch: [0-9]* passed, 0 failed
COV_PASS_top            = ^$(1): [0-9]* passed, 0 failed

# inputs made by the units' own rules
COV_INPUTS_mmul2    = $(MODEL_LIB)
COV_INPUTS_mmul8    = $(MODEL_LIB)
COV_INPUTS_core     = $(MODEL_LIB)
COV_INPUTS_keygen   = $(KEYGEN_BUILD)/keygen.f $(KEYGEN_ECC).so
COV_INPUTS_top      = $(TOP_TLM_LIB).so
COV_RUN_INPUTS_bnalu    = $(BNALU_BUILD)/vectors.hex
COV_RUN_INPUTS_core     = $(COV_CORE_CASES)
COV_RUN_INPUTS_divstep  = $(DIVSTEP_CASES)
COV_RUN_INPUTS_core_ecc = $(COV_CORE_ECC_CASES)
COV_RUN_INPUTS_keygen   = $(COV_KEYGEN_CASES)/%/rsa_e3.hex
COV_RUN_INPUTS_top      = $(TOP_FIXTURES) $(TOP_ECC_FIXTURES)

# The core testbenches take fewer keys here than in their unit tests, whose further keys repeat
# the equal-cycle checks.
COV_CORE_CASES     := $(COV_BUILD)/core/cases.txt
COV_CORE_ECC_CASES := $(COV_BUILD)/core_ecc/cases.txt

$(COV_CORE_CASES): dv/core/fixtures.py $(CORE_TB_DIRECTED)
	@mkdir -p $(@D)
	$(CORE_TB_PYTHON) dv/core/fixtures.py $@ --seed $(CORE_TB_SEED) --keys 4 \
	  $(addprefix --directed ,$(CORE_TB_DIRECTED))

$(COV_CORE_ECC_CASES): $(CORE_ECC_SCRIPTS)
	@mkdir -p $(@D)
	cd dv/core_ecc && $(CORE_ECC_PYTHON) cases.py $(abspath $@) --seed $(CORE_ECC_SEED) --set ci \
	  --private 2

# Each run of the key generator writes its keys into its case folder, so every run has a folder
# of its own, apart from the one of test-keygen.
COV_KEYGEN_CASES := $(COV_BUILD)/keygen/cases

$(COV_KEYGEN_CASES)/%/rsa_e3.hex: dv/keygen/keygen_cases.py
	@mkdir -p $(@D)
	$(KEYGEN_PYTHON) $< cases $(@D) --seed $(KEYGEN_SEED)

# BUILDS AND RUNS
# A build is always handed to Verilator, which leaves its output alone when no input changed, so
# that only changed C++ is compiled again. The runs of a bench are made again only when its
# binary is new or their own inputs changed. Every run keeps its verdict, passed or failed, so a
# later make call (make coverage after make test) reuses it and never repeats a stimulus. Wall and
# processor seconds of each step are kept beside its log.
cov_runs = $(addprefix $(COV_BUILD)/$(1)/,$(addsuffix .ran,$(COV_RUNS_$(1))))

# $(call cov_bench_rules,BENCH)
define cov_bench_rules
$(COV_BUILD)/$(1).built: $(COV_INPUTS_$(1)) FORCE
	@mkdir -p $(COV_BUILD)/$(1); binary=$(COV_BUILD)/$(1)/obj/Vtb; \
	  before=$$$$(stat -c %Y.%s $$$$binary 2>/dev/null || true); TIMEFORMAT='%R %U %S'; \
	  if { time CCACHE_DIR=$(COV_CCACHE_DIR) $(VERILATOR) $(COV_VERILATOR_FLAGS) \
	    -MAKEFLAGS "$(call cov_opt,$(1)) $(COV_CCACHE)" \
	    --build-jobs $(or $(COV_JOBS_$(1)),$(COV_JOBS)) -f $(word 1,$(COV_$(1))) \
	    --top-module $(word 2,$(COV_$(1))) $(wordlist 3,99,$(COV_$(1))) --Mdir $(COV_BUILD)/$(1)/obj \
	    -o Vtb > $(COV_BUILD)/$(1)/build.log 2>&1; } 2> $(COV_BUILD)/$(1)/build.try; then \
	    after=$$$$(stat -c %Y.%s $$$$binary); \
	    if test -f $$@ && test -n "$$$$before" && test "$$$$before" = "$$$$after"; then \
	      echo "coverage: $(1) up to date"; \
	    else mv $(COV_BUILD)/$(1)/build.try $(COV_BUILD)/$(1)/build.time; \
	      rm -f $(COV_BUILD)/$(1).failed $(COV_BUILD)/$(1)/*.dat $(COV_BUILD)/$(1)/*.ran; \
	      find $(COV_BUILD)/$(1) -maxdepth 1 -name '*.time' ! -name build.time -delete; \
	      echo "coverage: $(1) built"; touch $$@; fi; \
	  else rm -f $$@ $(COV_BUILD)/$(1)/*.dat $(COV_BUILD)/$(1)/*.ran; \
	    echo "coverage: $(1) does not build (log $(COV_BUILD)/$(1)/build.log)"; \
	    echo build > $(COV_BUILD)/$(1).failed; fi

# A build that failed leaves no binary to run, and the bench is already marked as failed.
$(COV_BUILD)/$(1)/%.ran: $(COV_BUILD)/$(1).built $(COV_RUN_INPUTS_$(1))
	@rm -f $$@ $$(basename $$@).dat; TIMEFORMAT='%R %U %S'; \
	if grep -qs '^build$$$$' $(COV_BUILD)/$(1).failed; then exit 0; fi; \
	if test -f $(COV_BUILD)/$(1).failed; then sed -i '/^$$*$$$$/d' $(COV_BUILD)/$(1).failed; \
	  test -s $(COV_BUILD)/$(1).failed || rm -f $(COV_BUILD)/$(1).failed; fi; \
	if { time $(COV_BUILD)/$(1)/obj/Vtb $(COV_RUN_FLAGS) $$(call COV_ARGS_$(1),$$*) \
	    +verilator+coverage+file+$$(basename $$@).dat > $$(basename $$@).log 2>&1; } \
	    2> $$(basename $$@).time && grep -aq "$$(call COV_PASS_$(1),$$*)" $$(basename $$@).log; then \
	  echo "coverage: $(1) $$* passed"; echo passed > $$@; \
	else echo "coverage: $(1) $$* failed (log $$(basename $$@).log)"; \
	  echo $$* >> $(COV_BUILD)/$(1).failed; echo failed > $$@; fi

# $(call cov_verdict,BENCH,RUNS): a unit test's verdict from the runs of its bench. A failure
# prints the run's error lines, which the mutant runs read to tell a failing test from a build
# that failed.
cov_verdict_$(1) = if grep -qs '^build$$$$' $(COV_BUILD)/$(1).failed \
	  || ! test -f $(COV_BUILD)/$(1).built; then \
	  tail -30 $(COV_BUILD)/$(1)/build.log; echo "$(1): Verilator build failed"; exit 1; fi; \
	failed=""; for run in $$(1); do grep -qx passed $(COV_BUILD)/$(1)/$$$$run.ran \
	  || failed="$$$$failed $$$$run"; done; \
	for run in $$$$failed; do \
	  grep -aE '%(Error|Fatal)|[1-9][0-9]* failed' $(COV_BUILD)/$(1)/$$$$run.log | head -20; \
	  tail -20 $(COV_BUILD)/$(1)/$$$$run.log; done; \
	test -z "$$$$failed" || { echo "$(1): Verilator runs failed:$$$$failed"; exit 1; }

# The unit's own test target takes its verdict from these runs, all of them or one.
.PHONY: verilator-$(1)
verilator-$(1): $(call cov_runs,$(1))
	@$$(call cov_verdict_$(1),$(COV_RUNS_$(1)))

verilator-$(1)-%: $(COV_BUILD)/$(1)/%.ran FORCE
	@$$(call cov_verdict_$(1),$$*)
endef
$(foreach bench,$(COV_BENCHES),$(eval $(call cov_bench_rules,$(bench))))

# TOP-LEVEL VERDICTS
# The tests of the two-core build that the coverage build runs take their verdict from its runs,
# and the rest of TOP_CI_SMALL runs on the simulator. The known failures run apart (Makefile).
TOP_CI_SIM_SMALL = $(filter-out $(COV_TOP_TESTS) $(TOP_KNOWN_FAILING:test-top-small-%=%),$(TOP_CI_SMALL))

test-top: $(addprefix test-top-small-,$(TOP_CI_SIM_SMALL)) $(addprefix verilator-top-,$(COV_TOP_TESTS))

.PHONY: coverage
coverage: $(foreach bench,$(COV_BENCHES),$(call cov_runs,$(bench)))
	@rm -f $(COV_BUILD)/merged.dat
	verilator_coverage -write $(COV_BUILD)/merged.dat $(wildcard $(COV_BUILD)/*/*.dat)
	python3 dv/coverage/coverage.py $(COV_BUILD)/merged.dat --target $(COV_TARGET) \
	  --exclusions dv/coverage/exclusions.tsv --cover-points dv/coverage/cover_points.txt \
	  --build $(COV_BUILD) --benches "$(COV_BENCHES)"
