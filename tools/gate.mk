# =============================================================================
# gate.mk : eqcheck of unit netlists and gate-level runs in Poppy
# =============================================================================

# make equiv-<unit>                    synthesize the unit with stages, prove it
# make equiv-<unit> NETLIST=FILE       prove another netlist of the unit, such
#                                      as a routed one, in <unit>-netlist
# make equiv                           every unit, then the table of results
#
# A netlist given by NETLIST is taken at the layout's size of its unit
# (PNR_DEFINES_<unit> and PNR_PARAMETERS_<unit>), or at full size with
# EQ_SIZE=full. The hints then come from a synthesis at that size. A unit
# whose synthesis misses timing is still proved: timing is judged by make
# synth-<unit>, not here.

EQ_DIR      = $(BUILD)/eqcheck
EQ_WALL    ?= 1800
EQ_THREADS ?= 4
EQ_SIZE    ?= layout
NETLIST    ?=

EQ_LIB_DIR ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM
EQ_LIBS     = $(EQ_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
              $(EQ_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
              $(EQ_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
              $(EQ_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
              $(EQ_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
EQ_MACROS   = $(basename $(notdir $(shell cat $(MACRO_F))))

# clock inputs of each unit
EQ_CLOCKS         = i_clk
EQ_CLOCKS_gmii_rx = i_clk i_rx_clk
EQ_CLOCKS_tx      = i_clk i_gmii_tx_clk_a i_gmii_tx_clk_b
eq_clocks = $(or $(EQ_CLOCKS_$(1)),$(EQ_CLOCKS))

# size of a given netlist, and the folders of its run and of its hints
eq_sized      = $(and $(NETLIST),$(filter layout,$(EQ_SIZE)))
eq_defines    = $(if $(eq_sized),$(PNR_DEFINES_$(1)))
eq_parameters = $(if $(eq_sized),$(PNR_PARAMETERS_$(1)))
eq_synth      = $(EQ_DIR)/synth$(if $(call eq_defines,$(1))$(call eq_parameters,$(1)),-layout)/$(1)

.PHONY: equiv equiv-summary $(addprefix equiv-,$(SYNTH_UNITS))

$(addprefix equiv-,$(SYNTH_UNITS)): equiv-%:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	@if [ -z "$(NETLIST)" ] || [ ! -d $(call eq_synth,$*)/stages ]; then \
	  SYNTH_DEFINES="$(call eq_defines,$*)" SYNTH_PARAMETERS="$(call eq_parameters,$*)" \
	  $(MAKE) --no-print-directory synth-$* SYNTH_STAGES=1 SYNTH_DIR=$(patsubst %/,%,$(dir $(call eq_synth,$*))) \
	    SYNTH_EFFORT=medium || echo "synthesis of $* reported a failure; its netlist is still proved"; \
	  test -f $(call eq_synth,$*)/netlist.v -a -d $(call eq_synth,$*)/stages || \
	    { echo "synthesis of $* wrote no netlist or stages"; exit 1; }; \
	fi
	python3 tools/eqcheck.py --top tbr_$* --work $(EQ_DIR)/$*$(if $(NETLIST),-netlist) \
	  --netlist $(or $(NETLIST),$(call eq_synth,$*)/netlist.v) \
	  --hints $(call eq_synth,$*)/stages \
	  --sources $(MACRO_F) rtl/common/tbr_common.f rtl/$*/tbr_$*.f \
	  --defines $(call eq_defines,$*) --parameters $(call eq_parameters,$*) \
	  --libs $(EQ_LIBS) --macros $(EQ_MACROS) --clocks $(call eq_clocks,$*) \
	  --wall $(EQ_WALL) --threads $(EQ_THREADS)

# every unit runs, so one failure does not hide the others
equiv:
	@status=0; \
	for unit in $(SYNTH_UNITS); do \
	  $(MAKE) --no-print-directory equiv-$$unit || status=1; \
	done; \
	$(MAKE) --no-print-directory equiv-summary; \
	exit $$status

equiv-summary:
	@printf "%-16s %-6s %9s %7s %8s  %s\n" unit exit cells macros seconds verdict
	@for unit in $(SYNTH_UNITS) $(addsuffix -netlist,$(SYNTH_UNITS)); do \
	  file=$(EQ_DIR)/$$unit/result.txt; \
	  if [ -f $$file ]; then \
	    printf "%-16s %-6s %9s %7s %8s  %s\n" $$unit \
	      "$$(sed -n 's/^exit //p' $$file)" "$$(sed -n 's/^cells //p' $$file)" \
	      "$$(sed -n 's/^macros //p' $$file)" "$$(sed -n 's/^wall_seconds //p' $$file)" \
	      "$$(sed -n 's/^verdict //p' $$file | cut -c1-60)"; \
	    case $$unit in *-netlist) echo "  netlist $$(sed -n 's/^netlist //p' $$file), size $$(sed -n 's/^size //p' $$file)";; esac; \
	  else \
	    case $$unit in *-netlist) ;; *) printf "%-16s %s\n" $$unit "not run (a missing result is a fail)";; esac; \
	  fi; \
	done

# -----------------------------------------------------------------------------
# Gate-level runs of the whole top in Poppy
# -----------------------------------------------------------------------------

# make gate-sim        the test gate_smoke on the netlist of make synth-prp
# make gate-xreset     the netlist from X, every reset held for each count of
#                      GATE_RESET_CYCLES edges of its own clock, then every
#                      control output known
# GATE_XRESET_ARGS     plusargs of the reset test, such as +gmii_start_ns=200
#                      for GMII clocks that start after the core clock
# GATE_NETLIST=FILE    another netlist of tbr_prp

GATE_DIR           = $(BUILD)/gate
GATE_NETLIST      ?= $(SYNTH_DIR)/top/netlist.v
GATE_THREADS      ?= 4
GATE_SEED         ?= 71
GATE_RESET_CYCLES ?= 1 16
GATE_XRESET_ARGS  ?=
GATE_CELL_DIR     ?= $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_CELLS         = $(sort $(wildcard $(GATE_CELL_DIR)/*RVT*.v)) $(GATE_CELL_DIR)/empty.v

# cell models without timing, so every register starts at x
GATE_SIM = poppy sim -nospecify --threads $(GATE_THREADS) $(GATE_CELLS) -f $(MACRO_F) $(GATE_NETLIST)

# the netlist of make synth-prp is built when missing; a synthesis that misses
# timing still leaves its netlist
define gate_netlist
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	@if [ ! -f $(GATE_NETLIST) ] && [ "$(GATE_NETLIST)" = "$(SYNTH_DIR)/top/netlist.v" ]; then \
	  $(MAKE) --no-print-directory synth-prp || echo "synthesis of the top reported a failure"; \
	fi
	@test -f $(GATE_NETLIST) || { echo "no netlist $(GATE_NETLIST)"; exit 1; }
endef

# One run, which passes on exit 0 with 'RESULT: PASS checks=N', N > 0, and
# leaves pass or fail in its folder. $(1) name, $(2) sources and top,
# $(3) plusargs
define gate_run
	@rm -rf $(GATE_DIR)/$(1)
	@mkdir -p $(GATE_DIR)/$(1)
	@echo "$(1) on $(GATE_NETLIST), log $(GATE_DIR)/$(1)/sim.log"
	@start=$$(date +%s); \
	  $(GATE_SIM) $(2) $(SIM_SEED_OPT) $(GATE_SEED) $(3) > $(GATE_DIR)/$(1)/sim.log 2>&1; \
	  status=$$?; \
	  echo "wall_seconds $$(( $$(date +%s) - start ))" > $(GATE_DIR)/$(1)/runtime.txt; \
	  grep -v "warning" $(GATE_DIR)/$(1)/sim.log | grep -E "^(ERROR|MEASURE|RESULT|unknown|all resets)" | head -n 40; \
	  cat $(GATE_DIR)/$(1)/runtime.txt; \
	  checks=$$(sed -n 's/^RESULT: PASS checks=\([0-9]*\).*/\1/p' $(GATE_DIR)/$(1)/sim.log); \
	  if [ $$status -eq 0 ] && [ -n "$$checks" ] && [ "$$checks" -gt 0 ]; then \
	    echo pass > $(GATE_DIR)/$(1)/verdict; echo "$(1) passed"; \
	  else \
	    echo fail > $(GATE_DIR)/$(1)/verdict; echo "$(1) FAILED (exit $$status)"; \
	  fi

endef

# fails unless every named run passed
gate_verdict = @for name in $(1); do grep -qx pass $(GATE_DIR)/$$name/verdict 2>/dev/null || \
  { echo "gate-level run $$name failed"; exit 1; }; done

.PHONY: gate-sim gate-xreset

gate-sim:
	$(gate_netlist)
	$(call gate_run,gate_smoke,-f dv/gate/tbr_prp_gate_tb.f $(SIM_TOP_OPT) tbr_prp_tb,+test=gate_smoke +out=$(GATE_DIR)/gate_smoke)
	$(call gate_verdict,gate_smoke)

gate-xreset:
	$(gate_netlist)
	$(foreach cycles,$(GATE_RESET_CYCLES),$(call gate_run,gate_xreset_$(cycles),rtl/pkg/tbr_pkg.sv dv/gate/tbr_prp_xreset_tb.sv $(SIM_TOP_OPT) tbr_prp_xreset_tb,+reset_cycles=$(cycles) $(GATE_XRESET_ARGS)))
	$(call gate_verdict,$(addprefix gate_xreset_,$(GATE_RESET_CYCLES)))
