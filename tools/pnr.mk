# =============================================================================
# pnr.mk : gatesyn then laypnr under the stock flow, unit by unit
# =============================================================================

# make pnr              every unit in turn, then pnr/summary.rst
# make pnr-<unit>       one unit into $(BUILD)/pnr/<unit>; fails on any miss
# make pnr-summary      pnr/summary.rst from the runs in $(BUILD)/pnr
#
# run.txt names the last commit that changed rtl/.
#
# Layout settings are in pnr/config.mk, unit sizes in pnr/sizes.mk, and the
# constraints in syn/tbr_unit.sdc. Each unit is synthesized by tools/synth.tcl
# with the options of make synth-<unit> (same-polarity registers), and the
# netlist goes to the flow as SYNTH_NETLIST_FILES. The flow's own synthesis
# outputs are marked up to date with -o so that the flow does not rebuild them.
#
# The HSR node's own units run after the PRP units, each with the extra
# sources that tools/synth.mk gives it (SYNTH_SOURCES_<unit>). The clock and
# receive units are shared by both blocks and are laid out once.

include pnr/sizes.mk

PNR_UNITS   := clk gmii_rx regs dd gpub tx gsub classify $(SYNTH_HSR_UNITS)
PNR_CORES   ?= 4
PNR_DIR      = $(BUILD)/pnr
PNR_EXE     ?= /usr/local/bin/laypnr
PNR_CONFIG  := pnr/config.mk

.PHONY: pnr pnr-summary $(addprefix pnr-,$(PNR_UNITS))

# every unit runs even when an earlier one misses; the summary tells
pnr:
	@status=0; \
	  for unit in $(PNR_UNITS); do \
	    $(MAKE) --no-print-directory pnr-$$unit || status=1; \
	  done; \
	  $(MAKE) --no-print-directory pnr-summary || status=1; \
	  exit $$status

$(addprefix pnr-,$(PNR_UNITS)): pnr-%:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	@rm -rf $(PNR_DIR)/$*
	@mkdir -p $(PNR_DIR)/$*/synth
	@echo "layout of tbr_$* ($(PNR_SIZE_$*)) in $(PNR_DIR)/$*"
	@start=$$(date +%s); \
	  run=$(abspath $(PNR_DIR)/$*); \
	  results=$$run/results/asap7/$*/base; \
	  echo "target make pnr-$*" > $$run/run.txt; \
	  echo "size $(PNR_SIZE_$*)" >> $$run/run.txt; \
	  echo "sources $$(git log -1 --format=%h -- rtl)$$(git status --porcelain rtl | grep -q . \
	    && echo ' with local changes in rtl/')" >> $$run/run.txt; \
	  SYNTH_LIB_DIR=$(SYNTH_LIB_DIR) SYNTH_THREADS=$(PNR_CORES) SYNTH_EFFORT=medium \
	  SYNTH_TRIES=$(SYNTH_TRIES) \
	  SYNTH_DEFINES="$(PNR_DEFINES_$*)" SYNTH_PARAMETERS="$(PNR_PARAMETERS_$*)" \
	  gatesyn --run-record $$run/synth/run.json $(abspath tools/synth.tcl) \
	    tbr_$* $$run/synth $(abspath syn/tbr_unit.sdc) "" \
	    rtl/common/tbr_common.f $(SYNTH_SOURCES_$*) rtl/$*/tbr_$*.f > $$run/synth/synth.log 2>&1 \
	    || { echo "synthesis of tbr_$* failed, see $$run/synth/synth.log"; exit 1; }; \
	  mkdir -p $$results; \
	  cp $$run/synth/netlist.v $$results/1_2_yosys.v; \
	  cp syn/tbr_unit.sdc $$results/1_2_yosys.sdc; \
	  $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	    DESIGN_CONFIG=$(abspath $(PNR_CONFIG)) WORK_HOME=$$run UNIT=$* \
	    NUM_CORES=$(PNR_CORES) OPENROAD_EXE=$(PNR_EXE) \
	    -o $$results/1_2_yosys.v -o $$results/1_2_yosys.sdc finish > $$run/flow.log 2>&1; \
	  status=$$?; \
	  echo "flow_status $$status" >> $$run/run.txt; \
	  echo "wall_seconds $$(( $$(date +%s) - start ))" >> $$run/run.txt; \
	  test $$status -eq 0 || { echo "the flow stopped ($$status), see $$run/flow.log"; tail -n 20 $$run/flow.log; }
	@python3 pnr/report.py --check $(PNR_DIR)/$*

pnr-summary:
	python3 pnr/report.py --write pnr/summary.rst $(addprefix $(PNR_DIR)/,$(PNR_UNITS))
