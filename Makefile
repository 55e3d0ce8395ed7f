# =============================================================================
# Makefile : lint, test, elab, coverage, model, formal, mutants, synth, pnr
# =============================================================================

include tools/tools.mk
-include tools/synth.mk
-include tools/pnr.mk

BUILD     ?= build
RTL_F     := rtl/tbr_prp.f
HSR_F     := rtl/tbr_hsr.f
MACRO_F   := rtl/macros/macros_sim.f
ONLY      ?=
JOBS      ?=

.PHONY: all ci lint lint-regmap lint-verilator lint-slang test elab coverage model formal formal-long mutants synth clean tools-check

all: lint test elab

# the checks run by continuous integration
ci: tools-check lint test coverage elab mutants formal

# -----------------------------------------------------------------------------
# Lint
# -----------------------------------------------------------------------------

lint: lint-regmap lint-verilator lint-slang

# the outputs of the register list must match it
lint-regmap:
	python3 dv/scripts/gen_regs.py --check

lint-verilator:
	verilator --lint-only -Wall --top-module tbr_prp $(wildcard rtl/lint/*.vlt) -f $(MACRO_F) -f $(RTL_F)
	verilator --lint-only -Wall --top-module tbr_hsr $(wildcard rtl/lint/*.vlt) -f $(MACRO_F) -f $(HSR_F)

lint-slang:
	slang --top tbr_prp -f $(MACRO_F) -f $(RTL_F)
	slang --top tbr_hsr -f $(MACRO_F) -f $(HSR_F)

# -----------------------------------------------------------------------------
# Simulation tests
# -----------------------------------------------------------------------------

test:
	python3 dv/scripts/run_tests.py --build $(BUILD)/test $(if $(ONLY),--only '$(ONLY)') $(if $(JOBS),--jobs $(JOBS))
	$(if $(ONLY),,python3 dv/scripts/check_pcaps.py)

# -----------------------------------------------------------------------------
# Line, branch and cover-point coverage in Verilator
# -----------------------------------------------------------------------------

coverage:
	python3 dv/scripts/coverage.py --build $(BUILD)/coverage $(if $(ONLY),--only '$(ONLY)') $(if $(JOBS),--jobs $(JOBS))

# -----------------------------------------------------------------------------
# Elaboration check
# -----------------------------------------------------------------------------

elab:
	mkdir -p $(BUILD)/elab
	$(call elab_cmd,tbr_prp,$(shell cat $(MACRO_F)),$(RTL_F)) > $(BUILD)/elab/elab.log 2>&1 || (cat $(BUILD)/elab/elab.log; exit 1)
	tail -n 5 $(BUILD)/elab/elab.log
	$(call elab_cmd,tbr_hsr,$(shell cat $(MACRO_F)),$(HSR_F)) > $(BUILD)/elab/elab_hsr.log 2>&1 || (cat $(BUILD)/elab/elab_hsr.log; exit 1)
	tail -n 5 $(BUILD)/elab/elab_hsr.log

# -----------------------------------------------------------------------------
# Proofs and protocol models
# -----------------------------------------------------------------------------

FORMAL_JOBS ?= $(shell nproc)

# every proof of dv/formal/proofs.tsv in the set ci, each under its time limit
formal:
	python3 dv/formal/run.py --build $(BUILD)/formal --jobs $(FORMAL_JOBS) --set ci

# the proofs too long for continuous integration
formal-long:
	python3 dv/formal/run.py --build $(BUILD)/formal --jobs $(FORMAL_JOBS) --set long

model:
	bash dv/murphi/run.sh $(BUILD)/model

# -----------------------------------------------------------------------------
# Mutants: one-line faults of the mutant table, each run against its test
# -----------------------------------------------------------------------------

mutants:
	BUILD=$(BUILD) python3 dv/mutants/run.py

clean:
	rm -rf $(BUILD)

# gate-level targets, which need the unit list of tools/synth.mk
-include tools/gate.mk
