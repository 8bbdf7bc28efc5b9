# =============================================================================
# tools.mk  Team tool commands and their make targets
# =============================================================================

TEAM_SIM   := poppy
SYNTH_TOOL := gatesyn
ROUTER_EXE := /usr/local/bin/laypnr
FLOW_HOME  ?= /opt/orfs/flow

# Synthesis lint refuses latches, loops and undriven or multiply driven nets
ELAB_LINT  := $(SYNTH_TOOL) lint --rules chip --no-latches

.PHONY: elab synth pnr check-tools test-team-sim

# Team tools that CI needs; none comes from a package
check-tools:
	@for tool in $(TEAM_SIM) $(SYNTH_TOOL); do \
	  command -v $$tool > /dev/null || { echo "check-tools: FAILED, $$tool not found"; exit 1; }; \
	done

test-team-sim:
	$(MAKE) test SIM=$(TEAM_SIM) SELECT=dv/tests/team_sim.select

# -----------------------------------------------------------------------------
# Synthesis lint
# -----------------------------------------------------------------------------

elab:
	@mkdir -p build/elab; status=0; index=0; \
	while read -r top filelist overrides; do \
	  index=$$((index + 1)); log=build/elab/$$index-$$top.log; \
	  if [ ! -f "$$filelist" ]; then \
	    echo "elab: FAILED, file list $$filelist of $$top does not exist"; status=1; continue; \
	  fi; \
	  if $(ELAB_LINT) --top $$top $$overrides $(addprefix -v ,$(MEM_MODELS)) -f $$filelist \
	       > $$log 2>&1 < /dev/null && ! grep -q -E '^(Warning|ERROR|Error)' $$log; then \
	    echo "elab: passed $$top $$overrides"; \
	  else \
	    echo "elab: FAILED $$top $$overrides ($$log)"; grep -E '^(Warning|ERROR|Error)' $$log || true; status=1; \
	  fi; \
	done < <(grep -v -e '^\s*#' -e '^\s*$$' rtl/lint_builds.txt); \
	exit $$status

# -----------------------------------------------------------------------------
# Synthesis
# -----------------------------------------------------------------------------

synth:
	tools/synth.sh $(TOP) $(FILELIST) build/synth/$(TOP) $(SYNTH_PARAMS)

# -----------------------------------------------------------------------------
# Place and route
# -----------------------------------------------------------------------------

PNR_DIR     := build/pnr/$(TOP)
PNR_RESULTS := $(CURDIR)/$(PNR_DIR)/results/asap7/$(TOP)/base

# Keep the copied netlist of an earlier call while synthesis and constraints are
# unchanged, or the flow redoes every stage
PNR_CURRENT = $(shell test -f $(PNR_RESULTS)/1_2_yosys.v \
  && ! test build/synth/$(TOP)/$(TOP).v -nt $(PNR_RESULTS)/1_2_yosys.v \
  && ! test syn/dgv_top.sdc -nt $(PNR_RESULTS)/1_2_yosys.sdc && echo yes)
PNR_KEEP = $(if $(PNR_CURRENT),-o $(PNR_RESULTS)/1_2_yosys.v -o $(PNR_RESULTS)/1_2_yosys.sdc)

pnr:
	@test -x $(ROUTER_EXE) || { echo "pnr: FAILED, $(ROUTER_EXE) not found"; exit 1; }
	@test -f $(FLOW_HOME)/Makefile || { echo "pnr: FAILED, no flow in $(FLOW_HOME)"; exit 1; }
	@test -f build/synth/$(TOP)/$(TOP).v || { echo "pnr: FAILED, run make synth TOP=$(TOP) first"; exit 1; }
	@test -f $(FILELIST) || { echo "pnr: FAILED, file list $(FILELIST) does not exist"; exit 1; }
	mkdir -p $(PNR_DIR)
	$(MAKE) -C $(PNR_DIR) -f $(FLOW_HOME)/Makefile $(PNR_KEEP) DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	  WORK_HOME=$(CURDIR)/$(PNR_DIR) PROJECT_ROOT=$(CURDIR) DESIGN_NAME=$(TOP) \
	  DESIGN_FILELIST=$(CURDIR)/$(FILELIST) \
	  OPENROAD_EXE=$(ROUTER_EXE) NUM_CORES=$(JOBS) FLOW_HOME=$(FLOW_HOME) \
	  SYNTH_NETLIST_FILES=$(CURDIR)/build/synth/$(TOP)/$(TOP).v
