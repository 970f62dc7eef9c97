# EQUIVALENCE PROOFS OF MUTANTS
# A survivor listed in mutants/proofs.tsv runs its proof target. The target writes the row's file
# mutated into its own folder, renames the module, and proves the copy equal to the original
# beside it. It fails unless the proof ends in a pass.
MUTANT_PROOF_BUILD := $(abspath $(BUILD))/mutants/proof
hash := \#

# $(call mutant_proof,ID,FILE,MODULE,SBY,SOURCES[,SED]): the mutated FILE, its MODULE renamed with
# the suffix _mutant and SED applied, proved by SBY with SOURCES
define mutant_proof
	@rm -rf $(MUTANT_PROOF_BUILD)/$(1) && mkdir -p $(MUTANT_PROOF_BUILD)/$(1)
	python3 mutants/run.py mutants/table.tsv --write $(1) $(MUTANT_PROOF_BUILD)/$(1)/mutated.sv
	sed -e 's/^module $(3)\b/module $(3)_mutant/' $(if $(6),-e '$(6)') $(MUTANT_PROOF_BUILD)/$(1)/mutated.sv \
	  > $(MUTANT_PROOF_BUILD)/$(1)/$(3)_mutant.sv
	grep -q '^module $(3)_mutant\b' $(MUTANT_PROOF_BUILD)/$(1)/$(3)_mutant.sv
	! diff -q $(2) $(MUTANT_PROOF_BUILD)/$(1)/mutated.sv > /dev/null
	{ cat $(4); echo; echo '[files]'; \
	  printf '%s\n' $(abspath $(5)) $(MUTANT_PROOF_BUILD)/$(1)/$(3)_mutant.sv; } \
	  > $(MUTANT_PROOF_BUILD)/$(1)/$(1).sby
	cd $(MUTANT_PROOF_BUILD)/$(1) && timeout $(FORMAL_TIMEOUT) $(SBY) -f -d run $(1).sby \
	  > $(1).log 2>&1 || { grep -E "DONE|Assert failed|ERROR" $(1).log | tail -5; \
	  echo "mutant-proof-$(1): no proof (log $(MUTANT_PROOF_BUILD)/$(1)/$(1).log)"; exit 1; }
	grep -q '^PASS' $(MUTANT_PROOF_BUILD)/$(1)/run/status
	@echo "mutant-proof-$(1): $(3) with the row applied is equal to the original"
endef

.PHONY: mutant-proof-M036
# The mutated copy's multipliers hand on the products of the original's, so that the solver never
# compares two multipliers.
MUTANT_PROOF_M036 := rtl/common/srg_pkg.sv rtl/keygen/srg_divstep_pkg.sv rtl/core/srg_mult32_pipe.sv \
  rtl/keygen/srg_keygen_divstep_pass.sv mutants/equiv/mult_free.sv mutants/equiv/divstep_pass_miter.sv

mutant-proof-M036:
	$(call mutant_proof,M036,rtl/keygen/srg_keygen_divstep_pass.sv,srg_keygen_divstep_pass,$(strip \
	  mutants/equiv/M036.sby),$(MUTANT_PROOF_M036),s/srg_mult32_pipe u_mult/srg_mult32_pipe_free $(hash)(.LANE(lane)) u_mult/)
