# =============================================================================
# synth.mk : gatesyn runs of the whole top and of each unit
# =============================================================================

# make synth            every block whole: synth-prp, then synth-hsr; fails if
#                       either misses
# make synth-prp        whole PRP block (rtl/tbr_prp.f), syn/tbr_prp.sdc
# make synth-<unit>     one unit alone, syn/tbr_unit.sdc
# make synth-hsr        whole HSR node (rtl/tbr_hsr.f), syn/tbr_hsr.sdc
# make synth-hsr_<unit> one HSR unit alone, syn/tbr_unit.sdc
# make synth-summary    syn/summary.rst from the reports in $(BUILD)/synth
# make synth-snapshot   the committed rtl/ of HEAD in $(BUILD)/synth/head; give
#                       SYNTH_ROOT=$(BUILD)/synth/head to a run to read it there

SYNTH_LIB_DIR ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_THREADS ?= 4
SYNTH_EFFORT  ?= medium
# builds from this many seeds, the best by the layout estimate kept, because
# one build's slack moves by tens of ps with any change of the text
SYNTH_TRIES   ?= 4
SYNTH_ROOT    ?= .
SYNTH_STAGES  ?= 0
SYNTH_UNITS   := clk gmii_rx classify dd regs gsub gpub tx
SYNTH_DIR      = $(BUILD)/synth

# units kept as modules in the top run, for cells and area by unit
SYNTH_KEEP    := $(addprefix tbr_,$(SYNTH_UNITS))

# HSR node: its own units, which also use the shared clock and receive units
SYNTH_HSR_UNITS := hsr_parse hsr_dd hsr_fwd hsr_tx hsr_host hsr_regs
SYNTH_HSR_KEEP  := tbr_clk tbr_gmii_rx $(addprefix tbr_,$(SYNTH_HSR_UNITS))

# sources of each HSR unit beyond rtl/common/tbr_common.f and its own list
SYNTH_HSR_PKG            := rtl/pkg/tbr_hsr_pkg.sv
SYNTH_SOURCES_hsr_parse  := $(SYNTH_HSR_PKG)
SYNTH_SOURCES_hsr_dd     := $(SYNTH_HSR_PKG) rtl/dd/tbr_dd_pkg.sv rtl/dd/tbr_dd_window.sv
SYNTH_SOURCES_hsr_fwd    := $(SYNTH_HSR_PKG)
SYNTH_SOURCES_hsr_tx     := $(SYNTH_HSR_PKG) rtl/tx/tbr_tx_pkg.sv rtl/tx/tbr_tx_mac.sv \
                            rtl/tx/tbr_tx_port_state.sv rtl/tx/tbr_tx_stamp.sv
SYNTH_SOURCES_hsr_host   := $(SYNTH_HSR_PKG) rtl/regs/tbr_regs_pkg.sv rtl/regs/tbr_regs_ring.sv \
                            rtl/regs/tbr_regs_reader.sv
SYNTH_SOURCES_hsr_regs   := $(SYNTH_HSR_PKG) rtl/tx/tbr_tx_pkg.sv rtl/regs/tbr_regs_pkg.sv \
                            rtl/regs/tbr_regs_axil.sv

# the commit that the sources come from, marked where rtl/ has local changes;
# taken when the run starts, as commits may land while it runs
synth_sources = $$(if [ -f $(SYNTH_ROOT)/COMMIT ]; then cat $(SYNTH_ROOT)/COMMIT; \
  else echo "$$(git rev-parse --short HEAD)$$(git status --porcelain rtl | grep -q . \
  && echo ' with local changes in rtl/')"; fi)

# a run at another effort keeps its own folder, beside the one at medium
synth_folder = $(1)$(if $(filter-out medium,$(SYNTH_EFFORT)),-$(SYNTH_EFFORT))

# $(1) top, $(2) folder name, $(3) SDC, $(4) kept modules, $(5) file lists,
# $(6) make target
define synth_run
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	@rm -rf $(SYNTH_DIR)/$(2)
	@mkdir -p $(SYNTH_DIR)/$(2)
	@echo "synthesis of $(1) into $(SYNTH_DIR)/$(2), sources in $(SYNTH_ROOT)"
	@start=$$(date +%s); \
	  sources="$(synth_sources)"; \
	  cd $(SYNTH_ROOT) && \
	  SYNTH_LIB_DIR=$(SYNTH_LIB_DIR) SYNTH_THREADS=$(SYNTH_THREADS) SYNTH_EFFORT=$(SYNTH_EFFORT) \
	  SYNTH_TRIES=$(SYNTH_TRIES) \
	  SYNTH_STAGES=$(SYNTH_STAGES) \
	  gatesyn --run-record $(abspath $(SYNTH_DIR)/$(2))/run.json $(abspath tools/synth.tcl) \
	    $(1) $(abspath $(SYNTH_DIR)/$(2)) $(abspath $(3)) "$(4)" $(5) \
	    > $(abspath $(SYNTH_DIR)/$(2))/synth.log 2>&1; \
	  status=$$?; \
	  cd $(CURDIR); \
	  echo "wall_seconds $$(( $$(date +%s) - start ))" >> $(SYNTH_DIR)/$(2)/runtime.txt; \
	  echo "target $(6)$(if $(filter-out medium,$(SYNTH_EFFORT)), SYNTH_EFFORT=$(SYNTH_EFFORT))" \
	    >> $(SYNTH_DIR)/$(2)/runtime.txt; \
	  echo "sources $$sources" >> $(SYNTH_DIR)/$(2)/runtime.txt; \
	  grep -E "^(ERROR|Warning)|FLOW-04[0-4]" $(SYNTH_DIR)/$(2)/synth.log; \
	  test $$status -eq 0 || { echo "synthesis of $(1) failed ($$status)"; exit 1; }
	@python3 tools/synth_summary.py --check $(SYNTH_DIR)/$(2)
endef

.PHONY: synth synth-prp synth-hsr synth-summary synth-snapshot $(addprefix synth-,$(SYNTH_UNITS)) \
  $(addprefix synth-,$(SYNTH_HSR_UNITS))

# both blocks run even when the first misses
synth:
	@status=0; \
	  $(MAKE) --no-print-directory synth-prp || status=1; \
	  $(MAKE) --no-print-directory synth-hsr || status=1; \
	  exit $$status

synth-prp:
	$(call synth_run,tbr_prp,$(call synth_folder,top),syn/tbr_prp.sdc,$(SYNTH_KEEP),$(RTL_F),make synth-prp)

# a unit alone; SYNTH_SOURCES_<unit> is empty for the PRP units
$(addprefix synth-,$(SYNTH_UNITS) $(SYNTH_HSR_UNITS)): synth-%:
	$(call synth_run,tbr_$*,$(call synth_folder,$*),syn/tbr_unit.sdc,,rtl/common/tbr_common.f $(SYNTH_SOURCES_$*) rtl/$*/tbr_$*.f,make synth-$*)

synth-hsr:
	$(call synth_run,tbr_hsr,$(call synth_folder,hsr),syn/tbr_hsr.sdc,$(SYNTH_HSR_KEEP),$(HSR_F),make synth-hsr)

synth-summary:
	python3 tools/synth_summary.py --write syn/summary.rst $(SYNTH_DIR)

synth-snapshot:
	rm -rf $(SYNTH_DIR)/head
	mkdir -p $(SYNTH_DIR)/head
	git archive HEAD rtl | tar -x -C $(SYNTH_DIR)/head
	git rev-parse --short HEAD > $(SYNTH_DIR)/head/COMMIT
