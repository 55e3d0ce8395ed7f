# =============================================================================
# Makefile : lint, test, elab, coverage, model, formal, mutants, synth
# =============================================================================

include tools/tools.mk
-include tools/synth.mk

BUILD     ?= build
RTL_F     := rtl/tbr_prp.f
MACRO_F   := rtl/macros/macros_sim.f
ONLY      ?=
JOBS      ?=

.PHONY: all ci lint lint-verilator lint-slang test elab coverage model formal mutants synth clean tools-check

all: lint test elab

# the checks run by continuous integration
ci: tools-check lint test coverage elab mutants

# -----------------------------------------------------------------------------
# Lint
# -----------------------------------------------------------------------------

lint: lint-verilator lint-slang

lint-verilator:
	verilator --lint-only -Wall --top-module tbr_prp $(wildcard rtl/lint/*.vlt) -f $(MACRO_F) -f $(RTL_F)

lint-slang:
	slang --top tbr_prp -f $(MACRO_F) -f $(RTL_F)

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

# -----------------------------------------------------------------------------
# Proofs and protocol models
# -----------------------------------------------------------------------------

SBY_FILES := $(sort $(wildcard dv/formal/*/*.sby))

formal:
	@test -n "$(SBY_FILES)" || { echo "no proof found"; exit 1; }
	@mkdir -p $(BUILD)/formal
	@status=0; for sby in $(SBY_FILES); do \
	  name=$$(basename $$sby .sby); \
	  if sby -f -d $(BUILD)/formal/$$name $$sby > $(BUILD)/formal/$$name.log 2>&1; then \
	    echo "PASS $$sby"; else echo "FAIL $$sby (see $(BUILD)/formal/$$name.log)"; status=1; fi; \
	done; exit $$status

model:
	bash dv/murphi/run.sh $(BUILD)/model

# -----------------------------------------------------------------------------
# Mutants: one-line faults of the mutant table, each run against its test
# -----------------------------------------------------------------------------

mutants:
	BUILD=$(BUILD) python3 dv/mutants/run.py

clean:
	rm -rf $(BUILD)
