# MUTANTS
# Every row of the table is a deliberate test bug, applied to a copy of rtl/ under $(MUTANT_BUILD).
MUTANT_TABLE ?= dv/mutants/mutants.tsv
MUTANT_WAIVERS ?= dv/mutants/waivers.tsv
MUTANT_BUILD ?= $(BUILD_DIR)/mutants
MUTANT_JOBS ?= 4
MUTANT_TIMEOUT ?= 900
MUTANTS ?=
EQY ?= eqy

.PHONY: mutants
mutants:
	@mkdir -p $(MUTANT_BUILD)
	@python3 dv/mutants/run.py --table $(MUTANT_TABLE) --waivers $(MUTANT_WAIVERS) --build $(MUTANT_BUILD) \
	  --results $(MUTANT_BUILD)/results.tsv --jobs $(MUTANT_JOBS) --timeout $(MUTANT_TIMEOUT) \
	  --make "$(MAKE)" --eqy "$(EQY)" $(if $(strip $(MUTANTS)),--only $(MUTANTS))
