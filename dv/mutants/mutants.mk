# MUTANTS
# Every row of the table is a deliberate test bug, applied to a copy of rtl/ under $(MUTANT_BUILD). Each row
# ends in one class: killed, proved equivalent, waived, known survivor or not killed. The run fails on a row
# not killed, on more than MUTANT_MAX_WAIVED waived rows, and on a waiver or known survivor without a reason,
# without a row in the table, or of a row that is killed or proved. A bounded proof proves nothing, so its
# row is waived, a known survivor or not killed. The counts land in $(MUTANT_BUILD)/summary.txt.
MUTANT_TABLE ?= dv/mutants/mutants.tsv
MUTANT_WAIVERS ?= dv/mutants/waivers.tsv
MUTANT_MAX_WAIVED ?= 2
MUTANT_BUILD ?= $(BUILD_DIR)/mutants
MUTANT_JOBS ?= 4
MUTANT_TIMEOUT ?= 900
MUTANTS ?=
MUTANT_PROOF_TIMEOUT ?= 1200
MUTANT_PROOF_JOBS ?= 2
YOSYS ?= yosys
SBY ?= sby

.PHONY: mutants
mutants:
	@mkdir -p $(MUTANT_BUILD)
	@rm -f $(MUTANT_BUILD)/summary.txt
	@python3 dv/mutants/run.py --table $(MUTANT_TABLE) --waivers $(MUTANT_WAIVERS) \
	  --max-waived $(MUTANT_MAX_WAIVED) --build $(MUTANT_BUILD) --results $(MUTANT_BUILD)/results.tsv \
	  --summary $(MUTANT_BUILD)/summary.txt --jobs $(MUTANT_JOBS) --timeout $(MUTANT_TIMEOUT) \
	  --make "$(MAKE)" --yosys "$(YOSYS)" --sby "$(SBY)" --proof-timeout $(MUTANT_PROOF_TIMEOUT) \
	  $(if $(strip $(MUTANTS)),--only $(MUTANTS))

# Rows with a proof in dv/mutants/equiv are proved equivalent without a simulation. A proof that
# fails, times out or ends undecided fails the target. A bounded proof that passes is reported as bounded
# and fails the target too, because only an unbounded proof shows a row equivalent.
.PHONY: mutant-proofs
mutant-proofs:
	@mkdir -p $(MUTANT_BUILD)/proofs
	@python3 dv/mutants/run.py --proofs-only --table $(MUTANT_TABLE) --waivers $(MUTANT_WAIVERS) \
	  --max-waived $(MUTANT_MAX_WAIVED) --build $(MUTANT_BUILD)/proofs \
	  --jobs $(MUTANT_PROOF_JOBS) --proof-timeout $(MUTANT_PROOF_TIMEOUT) --yosys "$(YOSYS)" --sby "$(SBY)" \
	  $(if $(strip $(MUTANTS)),--only $(MUTANTS))

# ANCHORS
# Rows of the table and the coverage references follow their statements after a merge or a reformat. Every
# anchor must hold at REANCHOR_BASE, and the step fails on a reference that it cannot place.
REANCHOR_BASE ?= HEAD

.PHONY: reanchor anchors-check
reanchor:
	@python3 dv/mutants/reanchor.py --base $(REANCHOR_BASE)

anchors-check:
	@python3 dv/mutants/reanchor.py --base $(REANCHOR_BASE) --check
