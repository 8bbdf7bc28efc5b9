# =============================================================================
# tools.mk  Team tool commands and their make targets
# =============================================================================

TEAM_SIM   := poppy
SYNTH_TOOL := gatesyn
ROUTER_EXE := /usr/local/bin/laypnr
FLOW_HOME  ?= /opt/orfs/flow

# Synthesis lint refuses latches, loops and undriven or multiply driven nets
ELAB_LINT  := $(SYNTH_TOOL) lint --rules chip --no-latches

.PHONY: elab synth pnr check-tools test-team-sim framerate-team-sim

# Team tools that CI needs; none comes from a package
check-tools:
	@for tool in $(TEAM_SIM) $(SYNTH_TOOL); do \
	  command -v $$tool > /dev/null || { echo "check-tools: FAILED, $$tool not found"; exit 1; }; \
	done

test-team-sim:
	$(MAKE) test SIM=$(TEAM_SIM) SELECT=dv/tests/team_sim.select

framerate-team-sim:
	$(MAKE) framerate SIM=$(TEAM_SIM)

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

SYNTH_THREADS ?= 3

# The whole design does not fit in memory flat, so each engine is built once.
# The reset register in front of each unit is kept apart, because synthesis
# would otherwise join the equal registers into a few that drive many units.
SYNTH_KEEP_dgv_top := dgv_engine dgv_reset_stage

# Each lane group has its own chains, which synthesis would otherwise join into
# one chain that drives every group
SYNTH_KEEP_dgv_np_array_flat   := dgv_np_chain
SYNTH_KEEP_dgv_np_array16_flat := dgv_np_chain

# At 16 rows eight register files of the seed window hold rows that the unit
# lacks. Synthesis would drop them while the reference of the equivalence
# check keeps them, and the check then finds them without a partner.
SYNTH_KEEP_MACROS_dgv_np_array16_flat := yes

# Hard blocks of a unit stay black boxes, timed by the slow corner model of
# their own layout where one exists
SYNTH_BLOCKS ?=
BLOCK_RESULTS = $(CURDIR)/build/pnr/$(1)/results/asap7/$(1)/base

synth:
	SYNTH_THREADS=$(SYNTH_THREADS) SYNTH_KEEP="$(SYNTH_KEEP_$(TOP))" SYNTH_BLOCKS="$(SYNTH_BLOCKS)" \
	  SYNTH_KEEP_MACROS="$(SYNTH_KEEP_MACROS_$(TOP))" \
	  SYNTH_BLOCK_LIBS="$(wildcard $(foreach block,$(SYNTH_BLOCKS),$(call BLOCK_RESULTS,$(block))/$(block)_WC.lib))" \
	  tools/synth.sh $(TOP) $(FILELIST) build/synth/$(TOP) $(SYNTH_PARAMS)

# -----------------------------------------------------------------------------
# Place and route
# -----------------------------------------------------------------------------

# Units of syn/pnr_units.txt, or UNIT alone, as top:file list:hard blocks
PNR_UNIT_FILE := syn/pnr_units.txt
UNIT          ?=
NUM_CORES     ?= 2
PNR_UNITS      = $(shell awk '!/^\s*(\#|$$)/ && ("$(UNIT)" == "" || $$1 == "$(UNIT)") { print $$1 ":" $$2 ":" $$3 }' $(PNR_UNIT_FILE))

PNR_DIR     := build/pnr/$(TOP)
PNR_RESULTS := $(CURDIR)/$(PNR_DIR)/results/asap7/$(TOP)/base

# Keep the copied netlist of an earlier call while synthesis and constraints are
# unchanged, or the flow redoes every stage
PNR_CURRENT = $(shell test -f $(PNR_RESULTS)/1_2_yosys.v \
  && ! test build/synth/$(TOP)/$(TOP).v -nt $(PNR_RESULTS)/1_2_yosys.v \
  && ! test syn/dgv_top.sdc -nt $(PNR_RESULTS)/1_2_yosys.sdc && echo yes)
PNR_KEEP = $(if $(PNR_CURRENT),-o $(PNR_RESULTS)/1_2_yosys.v -o $(PNR_RESULTS)/1_2_yosys.sdc)

.PHONY: pnr pnr-unit pnr-table pnr-abstract equiv gate-sim gate-reset

# Synthesis and layout of each unit, then the table of results
pnr:
	@test -n "$(PNR_UNITS)" || { echo "pnr: FAILED, no unit $(UNIT) in $(PNR_UNIT_FILE)"; exit 1; }
	@mkdir -p build/pnr; status=0; \
	for unit in $(PNR_UNITS); do \
	  IFS=: read -r top filelist blocks <<< "$$unit"; blocks=$${blocks//,/ }; log=build/pnr/$$top.log; \
	  echo "pnr: $$top ($$log)"; \
	  { (for block in $$blocks; do $(MAKE) --no-print-directory pnr-abstract TOP=$$block || exit 1; done) \
	    && $(MAKE) --no-print-directory synth TOP=$$top FILELIST=$$filelist SYNTH_BLOCKS="$$blocks" \
	    && $(MAKE) --no-print-directory pnr-unit TOP=$$top FILELIST=$$filelist; } > $$log 2>&1 \
	    || { echo "pnr: FAILED $$top"; tail -5 $$log; status=1; }; \
	done; \
	$(MAKE) --no-print-directory pnr-table || status=1; \
	exit $$status

pnr-table:
	$(PYTHON) syn/pnr_table.py $(foreach unit,$(PNR_UNITS),$(firstword $(subst :, ,$(unit))))

pnr-unit:
	@test -x $(ROUTER_EXE) || { echo "pnr: FAILED, $(ROUTER_EXE) not found"; exit 1; }
	@test -f $(FLOW_HOME)/Makefile || { echo "pnr: FAILED, no flow in $(FLOW_HOME)"; exit 1; }
	@test -f build/synth/$(TOP)/$(TOP).v || { echo "pnr: FAILED, run make synth TOP=$(TOP) first"; exit 1; }
	@test -f $(FILELIST) || { echo "pnr: FAILED, file list $(FILELIST) does not exist"; exit 1; }
	mkdir -p $(PNR_DIR)
	$(MAKE) -C $(PNR_DIR) -f $(FLOW_HOME)/Makefile $(PNR_KEEP) DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	  WORK_HOME=$(CURDIR)/$(PNR_DIR) PROJECT_ROOT=$(CURDIR) DESIGN_NAME=$(TOP) \
	  DESIGN_FILELIST=$(CURDIR)/$(FILELIST) \
	  OPENROAD_EXE=$(ROUTER_EXE) NUM_CORES=$(NUM_CORES) FLOW_HOME=$(FLOW_HOME) \
	  SYNTH_NETLIST_FILES=$(CURDIR)/build/synth/$(TOP)/$(TOP).v

# Abstract view and timing models of a finished layout, for a unit that takes
# it as a hard block; made again whenever the layout is newer
PNR_FINAL = $(PNR_RESULTS)/6_final.odb

pnr-abstract:
	@test -f $(PNR_FINAL) || { echo "pnr: FAILED, no layout of $(TOP), run make pnr UNIT=$(TOP) first"; exit 1; }
	@if [ -f $(PNR_RESULTS)/$(TOP).lef ] && [ ! $(PNR_FINAL) -nt $(PNR_RESULTS)/$(TOP).lef ]; then \
	  echo "pnr: abstract of $(TOP) is current"; \
	else \
	  $(MAKE) -C $(PNR_DIR) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	    WORK_HOME=$(CURDIR)/$(PNR_DIR) PROJECT_ROOT=$(CURDIR) DESIGN_NAME=$(TOP) \
	    OPENROAD_EXE=$(ROUTER_EXE) NUM_CORES=$(NUM_CORES) FLOW_HOME=$(FLOW_HOME) do-generate_abstract; \
	fi
	@for corner in WC BC; do \
	  test -f $(PNR_RESULTS)/$(TOP)_$$corner.lib || { echo "pnr: FAILED, no $$corner model of $(TOP)"; exit 1; }; \
	done

# -----------------------------------------------------------------------------
# Equivalence
# -----------------------------------------------------------------------------

# Each routed netlist against its RTL; a unit without a layout fails
equiv:
	@test -n "$(PNR_UNITS)" || { echo "equiv: FAILED, no unit $(UNIT) in $(PNR_UNIT_FILE)"; exit 1; }
	@status=0; \
	for unit in $(PNR_UNITS); do \
	  IFS=: read -r top filelist blocks <<< "$$unit"; \
	  EQUIV_BLOCKS="$${blocks//,/ }" \
	    tools/equiv.sh $$top $$filelist build/pnr/$$top/results/asap7/$$top/base/6_final.v || status=1; \
	done; \
	if [ $$status -ne 0 ]; then echo "equiv: FAILED"; exit 1; fi; echo "equiv: passed"

# -----------------------------------------------------------------------------
# Gate-level simulation
# -----------------------------------------------------------------------------

GATE_NETLIST := build/synth/dgv_top/dgv_top.v
GATE_CELLS    = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
                $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
GATE_TEST    ?= top_block_64x32
GATE_SEED    ?= 31
GATE_ARGS    ?= +TEST=job +JOBS=1

gate-sim gate-reset: gate-check

.PHONY: gate-check
gate-check:
	@test -f $(GATE_NETLIST) || { echo "gate: FAILED, run make synth TOP=dgv_top first"; exit 1; }
	@mkdir -p build/gate

# One block-based job on the synthesized netlist, cells without timing
gate-sim:
	tools/gate_sim.sh $(GATE_NETLIST) build/gate/sim tb_top $(GATE_SEED) "$(GATE_ARGS)" \
	  $(GATE_CELLS)

# From unknown values through reset, every control output must be known
gate-reset:
	tools/gate_sim.sh $(GATE_NETLIST) build/gate/reset tb_gate_reset $(GATE_SEED) "" \
	  $(GATE_CELLS)
