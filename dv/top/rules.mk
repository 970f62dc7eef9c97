# TOP-LEVEL TESTS
# The CI set runs a two-core, four-partition build for speed and the default build for a few
# tests. Keys and Miller-Rabin candidates are made afresh by the fixture script on every run.
TOP_BUILD    := $(BUILD)/top
TOP_FILES    := dv/top/tb_top.f
TOP_SEED     := 1
TOP_FIXTURES := $(TOP_BUILD)/fixtures.txt
TOP_ECC_FIXTURES := $(TOP_BUILD)/ecc_fixtures.txt
TOP_TLM_LIB  := $(TOP_BUILD)/libsrgtlm
TOP_CC       ?= gcc
TOP_CFLAGS   ?= -std=c11 -O2 -Wall -Wextra -fPIC
TOP_C_FILES  := dv/tlm/srg_tlm.c dv/tlm/srg_tlm_cost.c dv/model/srg_model.c dv/tlm/srg_tlm_ecc.c \
  dv/model/srg_ecc_model.c dv/tlm/srg_tlm_keygen.c
TOP_C_HEADERS := dv/tlm/srg_tlm.h dv/tlm/srg_tlm_cost.h dv/model/srg_model.h dv/tlm/srg_tlm_ecc.h \
  dv/model/srg_ecc_model.h dv/tlm/srg_tlm_keygen.h
TOP_LDLIBS   := -lcrypto
TOP_SOURCES  := $(wildcard dv/top/*.sv dv/top/*.svh) $(TOP_C_FILES) $(TOP_C_HEADERS)
PYTHON       ?= python3

TOP_TESTS_SMALL := smoke modexp public crt malformed unsupported cq_fail global_reset \
  part_reset part_reset_crt entropy random cq_full key_isolation composite_import reset_access \
  overflow_quota charges reset_crt_in_flight reset_idle part_reset_idle part_reset_read \
  part_reset_write
TOP_TESTS_DEFAULT := smoke modexp crt crt_all
TOP_TESTS_FULL := public crt malformed cq_fail part_reset part_reset_crt random charges \
  reset_crt_in_flight

# Both ends of every parameter range: the minimum build has one core, two PEs, two partitions and
# 2,048 bits, the default four, eight, eight and 4,096. CI takes the minimum and one-core builds.
TOP_BUILDS       := min layout two_pe half_bits
TOP_TESTS_BUILDS := min-smoke min-crt_all layout-crt_all

# The light-load bound behind a backlog fetched through the ring, with either partition busy and
# two job lengths, on the minimum and the default build.
TOP_TESTS_LIGHT_FETCH := light_fetch_0_150 light_fetch_1_150 light_fetch_0_450 light_fetch_1_450
TOP_TESTS_DEFAULT += $(TOP_TESTS_LIGHT_FETCH)
TOP_TESTS_BUILDS += $(addprefix min-,$(TOP_TESTS_LIGHT_FETCH))

# The same bound for short jobs between the rounds of a generation that holds no core of its own.
TOP_TESTS_DEFAULT += light_generation
TOP_TESTS_BUILDS += min-light_generation

TOP_TESTS_SWEEP  := smoke modexp public crt random crt_all part_reset key_isolation \
  composite_import reset_idle part_reset_idle part_reset_read part_reset_write ecc_sign_p256 \
  ecc_verify_p256 ecc_x25519 kg_p256

# On the one-core build the global reset test also predicts a signature from the entropy words
# taken after the reset.
test-top: test-top-one-reset_idle

# Tests that find faults of the design are listed here and in the known issues.
TOP_KNOWN_FAILING :=

# The testbench runs with the charge counters and the import that computes N.
TOP_SIM_ARGS    ?= $(TOP_MERGED_ARGS)
TOP_MERGED_ARGS := +import_computes_n +charge_counters

$(TOP_TLM_LIB).so: $(TOP_C_FILES) $(TOP_C_HEADERS)
	@mkdir -p $(@D)
	$(TOP_CC) $(TOP_CFLAGS) -shared $(TOP_C_FILES) -o $@ $(TOP_LDLIBS)

$(TOP_BUILD)/tlm_selftest: dv/tlm/tlm_selftest.c $(TOP_C_FILES) $(TOP_C_HEADERS)
	@mkdir -p $(@D)
	$(TOP_CC) $(TOP_CFLAGS) dv/tlm/tlm_selftest.c $(TOP_C_FILES) -o $@ $(TOP_LDLIBS)

.PHONY: test-top-tlm
test-top-tlm: $(TOP_BUILD)/tlm_selftest
	$(TOP_BUILD)/tlm_selftest

$(TOP_FIXTURES): dv/top/top_fixtures.py
	@mkdir -p $(@D)
	$(PYTHON) dv/top/top_fixtures.py $@ --seed $(TOP_SEED)

# $(call top_sim,TEST,BUILD,DEFINES): one test on one build, failing on a missing closing line
top_sim = $(call sim_run,$(TOP_FILES),tb_top,$(TOP_SEED),$(3) $(SIM_DPI_LIB) $(TOP_TLM_LIB) \
  +test=$(1) +fixtures=$(TOP_FIXTURES) +ecc_fixtures=$(TOP_ECC_FIXTURES) $(TOP_SIM_ARGS)) \
  > $(TOP_BUILD)/$(2)_$(1).log 2>&1 \
  || { tail -30 $(TOP_BUILD)/$(2)_$(1).log; echo "top: $(2) $(1) failed"; exit 1; }; \
  grep -h "^$(1): [0-9]* passed, 0 failed" $(TOP_BUILD)/$(2)_$(1).log \
  || { tail -30 $(TOP_BUILD)/$(2)_$(1).log; echo "top: $(2) $(1) failed"; exit 1; }

.PHONY: test-top test-top-full test-top-verilator test-top-sweep
TESTS += test-top $(TOP_KNOWN_FAILING)

test-top-small-%: $(TOP_TLM_LIB).so $(TOP_FIXTURES) $(TOP_ECC_FIXTURES) $(TOP_SOURCES) FORCE
	@$(call top_sim,$*,small,)

test-top-default-%: $(TOP_TLM_LIB).so $(TOP_FIXTURES) $(TOP_ECC_FIXTURES) $(TOP_SOURCES) FORCE
	@$(call top_sim,$*,default,+define+TB_DEFAULT_CFG)

define top_build_rule
test-top-$(1)-%: $$(TOP_TLM_LIB).so $$(TOP_FIXTURES) $$(TOP_ECC_FIXTURES) $$(TOP_SOURCES) FORCE
	@$$(call top_sim,$$*,$(1),+define+TB_BUILD_CFG=$$(BUILD_NAME_$(1)))
endef
$(foreach build,$(TOP_BUILDS),$(eval $(call top_build_rule,$(build))))

# The tests of the two-core build are gathered in TOP_CI_SMALL. Those that the coverage build
# runs take their verdict from it, and the others run on the simulator (dv/coverage/rules.mk).
TOP_CI_SMALL := $(TOP_TESTS_SMALL)

test-top: test-top-tlm $(addprefix test-top-default-,$(TOP_TESTS_DEFAULT)) \
  $(addprefix test-top-,$(TOP_TESTS_BUILDS))

test-top-full: test-top $(addprefix test-top-default-,$(TOP_TESTS_FULL)) test-top-verilator

test-top-sweep: $(foreach build,$(TOP_BUILDS) default,$(addprefix test-top-$(build)-,$(TOP_TESTS_SWEEP)))


# PERFORMANCE
# The targets of the specification on the default build, measured in simulated cycles, on
# fixtures that add RSA-2048 keys. They run on the simulator, because Verilator's build of the
# default configuration takes longer than the runs.
TOP_PERF_FIXTURES := $(TOP_BUILD)/perf_fixtures.txt

$(TOP_PERF_FIXTURES): dv/top/top_fixtures.py
	@mkdir -p $(@D)
	$(PYTHON) dv/top/top_fixtures.py $@ --seed $(TOP_SEED) --perf

# $(call top_perf,TEST,NAME[,ARGS]): one run on the default build, its figures taken from the log
top_perf = $(call sim_run,$(TOP_FILES),tb_top,$(TOP_SEED),+define+TB_DEFAULT_CFG $(SIM_DPI_LIB) \
  $(TOP_TLM_LIB) +test=$(1) +fixtures=$(TOP_PERF_FIXTURES) $(3) $(TOP_SIM_ARGS)) \
  > $(TOP_BUILD)/perf_$(1).log 2>&1 \
  || { grep -h "^$(2):\|ERROR" $(TOP_BUILD)/perf_$(1).log | head -20; echo "$(2): failed"; exit 1; }; \
  grep -h "^$(2):" $(TOP_BUILD)/perf_$(1).log; \
  grep -q "^$(1): [0-9]* passed, 0 failed" $(TOP_BUILD)/perf_$(1).log \
  || { grep "ERROR" $(TOP_BUILD)/perf_$(1).log | head; echo "$(2): failed"; exit 1; }

.PHONY: perf-sign perf-fair perf-flood
perf-sign: $(TOP_TLM_LIB).so $(TOP_PERF_FIXTURES) $(TOP_SOURCES)
	@$(call top_perf,perf_sign,perf-sign)

perf-fair: $(TOP_TLM_LIB).so $(TOP_PERF_FIXTURES) $(TOP_SOURCES)
	@$(call top_perf,perf_fair,perf-fair)

perf-flood: $(TOP_TLM_LIB).so $(TOP_PERF_FIXTURES) $(TOP_SOURCES)
	@$(call top_perf,flood,flood)

# Fairness at perf-fair's weights with 512-bit exponentiations alone, the shortest of them on
# partition 3, the shares read from BUSY (Test plan, section Performance runs).
.PHONY: perf-fair-public
perf-fair-public: $(TOP_TLM_LIB).so $(TOP_PERF_FIXTURES) $(TOP_SOURCES)
	@$(call top_perf,fair_public,perf-fair-public)

# Fairness with private jobs in perf-fair's mix, one kind in each test: RSA-2048 signatures,
# P-256 signatures and private 512-bit Miller-Rabin rounds. Every test runs to its end, and the
# target fails if any of them fails.
TOP_FAIR_PRIVATE := rsa2048 p256 rounds

.PHONY: perf-fair-private
perf-fair-private: $(TOP_TLM_LIB).so $(TOP_PERF_FIXTURES) $(TOP_ECC_FIXTURES) $(TOP_SOURCES)
	@$(MAKE) --no-print-directory -k $(addprefix perf-fair-private-,$(TOP_FAIR_PRIVATE))

perf-fair-private-%: $(TOP_TLM_LIB).so $(TOP_PERF_FIXTURES) $(TOP_ECC_FIXTURES) $(TOP_SOURCES) \
  FORCE
	@$(call top_perf,fair_private_$*,fair-private-$*,+ecc_fixtures=$(TOP_ECC_FIXTURES))

# Verilator runs the top-level coverage set from random register values (dv/coverage/rules.mk).
test-top-verilator: verilator-top

# ECC TESTS
# The one-core build lets a test control the entropy words a job takes.
TOP_TESTS_ECC_SMALL := ecc_sign_p256 ecc_verify_p256 ecc_ecdh_p256 ecc_x25519 ecc_import \
  ecc_entropy ecc_mixed ecc_part_reset
TOP_TESTS_ECC_ONE := ecc_nonce_p256
TOP_TESTS_ECC_LONG := ecc_sign_p384 ecc_sign_p521 ecc_verify_p384 ecc_verify_p521 \
  ecc_ecdh_p384 ecc_ecdh_p521 ecc_x25519_many
TOP_TESTS_ECC_LONG_ONE := ecc_nonce_p384 ecc_nonce_p521
TOP_TESTS_ECC_CI := ecc_sign_p256 ecc_verify_p256 ecc_ecdh_p256 ecc_x25519 ecc_import ecc_entropy \
  ecc_mixed ecc_part_reset
TOP_TESTS_ECC_SMALL += ecc_fault
TOP_TESTS_ECC_CI += ecc_fault

$(TOP_ECC_FIXTURES): dv/top/ecc_fixtures.py
	@mkdir -p $(@D)
	$(PYTHON) dv/top/ecc_fixtures.py $@ --seed $(TOP_SEED)

test-top-one-%: $(TOP_TLM_LIB).so $(TOP_FIXTURES) $(TOP_ECC_FIXTURES) $(TOP_SOURCES) FORCE
	@$(call top_sim,$*,one,+define+TB_ONE_CORE_CFG)

$(TOP_BUILD)/tlm_ecc_selftest: dv/tlm/tlm_ecc_selftest.c $(TOP_C_FILES) $(TOP_C_HEADERS)
	@mkdir -p $(@D)
	$(TOP_CC) $(TOP_CFLAGS) dv/tlm/tlm_ecc_selftest.c $(TOP_C_FILES) -o $@ $(TOP_LDLIBS)

.PHONY: test-top-tlm-ecc
test-top-tlm-ecc: $(TOP_BUILD)/tlm_ecc_selftest
	$(TOP_BUILD)/tlm_ecc_selftest

TESTS += test-top-tlm-ecc

.PHONY: test-top-ecc test-top-ecc-full
test-top-ecc: test-model-ecc test-top-tlm-ecc $(addprefix test-top-small-,$(TOP_TESTS_ECC_SMALL)) \
  $(addprefix test-top-one-,$(TOP_TESTS_ECC_ONE))

test-top-ecc-full: test-top-ecc $(addprefix test-top-small-,$(TOP_TESTS_ECC_LONG)) \
  $(addprefix test-top-one-,$(TOP_TESTS_ECC_LONG_ONE))

TOP_CI_SMALL += $(TOP_TESTS_ECC_CI)
test-top: $(addprefix test-top-one-,$(TOP_TESTS_ECC_ONE))

# KEY GENERATION
# Every new key is checked through its use, with libcrypto on the public part.
TOP_TESTS_KEYGEN := kg_rsa_e65537 kg_rsa_e3 kg_p256 kg_x25519 kg_two_parts kg_part_reset \
  kg_entropy kg_key_slot
TOP_TESTS_KEYGEN_LONG := kg_p384 kg_p521

# The libcrypto checks are tried on keys from Python's cryptography, each also tampered with.
.PHONY: test-top-tlm-keygen test-top-keygen test-top-keygen-full
test-top-tlm-keygen: $(TOP_TLM_LIB).so $(TOP_FIXTURES)
	$(PYTHON) dv/tlm/tlm_keygen_selftest.py $(TOP_TLM_LIB).so $(TOP_FIXTURES) --seed $(TOP_SEED)

TESTS += test-top-tlm-keygen
test-top: test-top-tlm-keygen

test-top-keygen: test-top-tlm test-top-tlm-keygen $(addprefix test-top-small-,$(TOP_TESTS_KEYGEN))

test-top-keygen-full: test-top-keygen $(addprefix test-top-small-,$(TOP_TESTS_KEYGEN_LONG) keygen_smoke)

TOP_CI_SMALL += $(TOP_TESTS_KEYGEN)

# Generations from chosen key-generation entropy. The fixture script makes candidates that meet
# each rule of the draw, and the model predicts p and q (or d) from them. The small streams run
# in CI, RSA-2048, RSA-4096, P-384 and P-521 on the default build in the long target.
TOP_KG_STREAMS      := $(TOP_BUILD)/kg_streams.txt
TOP_KG_STREAMS_LONG := $(TOP_BUILD)/kg_streams_long.txt
TOP_TESTS_KG_STREAM := kg_stream_e65537 kg_stream_e3 kg_stream_p256 kg_stream_x25519
TOP_TESTS_KG_LONG   := kg_long_rsa2048 kg_long_rsa4096 kg_long_p384 kg_long_p521

$(TOP_KG_STREAMS): dv/top/keygen_fixtures.py
	@mkdir -p $(@D)
	$(PYTHON) dv/top/keygen_fixtures.py $@ --seed $(TOP_SEED)

$(TOP_KG_STREAMS_LONG): dv/top/keygen_fixtures.py
	@mkdir -p $(@D)
	$(PYTHON) dv/top/keygen_fixtures.py $@ --seed $(TOP_SEED) --long

test-top-small-kg_stream_%: $(TOP_TLM_LIB).so $(TOP_FIXTURES) $(TOP_ECC_FIXTURES) \
  $(TOP_KG_STREAMS) $(TOP_SOURCES) FORCE
	@$(call top_sim,kg_stream_$*,small,+kg_streams=$(TOP_KG_STREAMS))

test-top-default-kg_long_%: $(TOP_TLM_LIB).so $(TOP_FIXTURES) $(TOP_ECC_FIXTURES) \
  $(TOP_KG_STREAMS_LONG) $(TOP_SOURCES) FORCE
	@$(call top_sim,kg_long_$*,default,+define+TB_DEFAULT_CFG +kg_streams=$(TOP_KG_STREAMS_LONG))

.PHONY: test-top-keygen-long
test-top-keygen-long: $(addprefix test-top-default-,$(TOP_TESTS_KG_LONG))
TOP_CI_SMALL += $(TOP_TESTS_KG_STREAM)

# Records rewritten under a queued signature, and the light-load bound while a generation and
# its partition's signatures hold every core.
TOP_TESTS_KG_REWRITE := kg_rewrite_generation kg_rewrite_import kg_rewrite_zeroize kg_light_load
TOP_CI_SMALL += $(TOP_TESTS_KG_REWRITE)

# Writers whose range meets another record, zeroizations that wait beside each other, and
# staging behind a running generation.
TOP_TESTS_KEY_RECORDS := kr_overlap_ecc_user_first kr_overlap_ecc_writer_first \
  kr_overlap_rsa_user_first kr_overlap_rsa_writer_first kr_overlap_zeroize kr_zeroize_beside \
  kg_staging_full
TOP_CI_SMALL += $(TOP_TESTS_KEY_RECORDS)

# On the default build the busy partition generates an RSA-2048 or RSA-4096 key and is reset once
# the other partition's P-256 key is made. With one key its signatures hold at most two cores.
TOP_TESTS_KG_LOAD_LONG := kg_light_load_long kg_light_load_one_key_long kg_light_load_rsa4096_long
test-top-keygen-long: $(addprefix test-top-default-,$(TOP_TESTS_KG_LOAD_LONG))

# A partition reset that finds a job of the partition in each stage of the queue manager that the
# other reset tests do not reach.
TOP_TESTS_RESET_STAGES := reset_stage_desc reset_stage_check reset_stage_stage reset_stage_read \
  reset_stage_ready reset_stage_zero reset_stage_end
TOP_CI_SMALL += $(TOP_TESTS_RESET_STAGES)

# An import that waits for its record's users beside the partition's later jobs, alone and with a
# partition reset.
TOP_TESTS_WRITER_WAIT := writer_wait_beside writer_wait_reset
TOP_CI_SMALL += $(TOP_TESTS_WRITER_WAIT)

# The halt of one partition by its alarm, and zeroizations of a record that a queued signature
# uses or an import holds.
TOP_TESTS_REVIEW_CASES := halt_on_alarm zeroize_queued_sign zeroize_waiting_import
TOP_CI_SMALL += $(TOP_TESTS_REVIEW_CASES)

# A signature whose verify-after-sign fails, by a corrupted hand-over word, beside another
# partition's signature, with the halt off and with it set.
TOP_TESTS_VERIFY_FAULT := verify_fault verify_fault_halt
TOP_CI_SMALL += $(TOP_TESTS_VERIFY_FAULT)

# Zeroizations that wait for the engine behind each other, and zeroizations of a record that an
# import or a generation holds. The public window's caps run on a 2,048-bit build in CI, and its
# widest tables at the build's largest size in the long run.
TOP_TESTS_ZEROIZE_WAIT := zeroize_bound zeroize_held_record zeroize_held_generation
TOP_CI_SMALL += $(TOP_TESTS_ZEROIZE_WAIT)
test-top: test-top-half_bits-modexp_window_caps
test-top-full: test-top-half_bits-modexp_window

# The fairness mix of the two-core build with private 512-bit Miller-Rabin rounds. Partition 0,
# of weight 1, holds 5.97% less than its share, because one round of 60,968 core-cycles is more
# than its quantum can even out over the window. It runs as a known failure.
TOP_KNOWN_FAILING += test-top-small-fair_rounds
KNOWN_MESSAGE_test-top-small-fair_rounds := a share is more than 5% from its weight's share
KNOWN_CHECKS_test-top-small-fair_rounds  := 1
KNOWN_LOG_test-top-small-fair_rounds     := $(TOP_BUILD)/small_fair_rounds.log

# A partition reset at offsets after the dispatch of each CRT half that cover its blinding-pair
# write-back, each followed by a signature with the same key. CI takes five offsets a half on the
# two-core, one-core and default builds, and the long target every second cycle from 280 to 360.
TOP_CI_SMALL += part_reset_pair
test-top: test-top-one-part_reset_pair test-top-default-part_reset_pair

.PHONY: test-top-reset-pair-long
test-top-reset-pair-long: $(addsuffix -part_reset_pair_sweep,test-top-small test-top-one \
  test-top-default)
test-top-full: test-top-reset-pair-long
