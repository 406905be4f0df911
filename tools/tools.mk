# =============================================================================
# tools.mk : commands of the simulator, synthesis, router and equivalence tools
# =============================================================================

# -----------------------------------------------------------------------------
# Simulation (Poppy)
# -----------------------------------------------------------------------------
TEST_RUN     = tools/run_tests.sh
MUTANT_RUN   = tools/run_mutants.sh

# -----------------------------------------------------------------------------
# Elaboration check and synthesis (gatesyn)
# -----------------------------------------------------------------------------
ELAB_RUN     = tools/elab.sh
SYNTH_TOOL   = gatesyn
SYNTH_SCRIPT = tools/synth.tcl

# $(call SYNTH_RUN,top,filelist,out_dir,reset,parameters,kept_units,build)
# With kept units, each of those modules keeps the ports of its text and no
# logic crosses its border (set_keep_hierarchy -in_place).
#
# The netlist depends on the order in which gatesyn meets the gates, which
# synthesize -seed draws anew. With seed 0 the default build missed 12.5 ns
# by 0.41 ns on a DDC product whose text had not changed since it met the
# clock (FLOW-044), and with seed 1 it meets it, so that build takes seed 1.
# The layout build keeps seed 0, from which the layout and the equivalence
# proofs were made.
SYNTH_SEED_default := 1
SYNTH_SEED_noopt   := 0
SYNTH_SEED_layout  := 0

define SYNTH_RUN
	@command -v $(SYNTH_TOOL) >/dev/null || { echo "error: synthesis tool '$(SYNTH_TOOL)' is not on PATH"; exit 1; }
	@test -f $(2) || { echo "error: file list $(2) is missing"; exit 1; }
	@mkdir -p $(3)
	SYNTH_KEPT_UNITS="$(strip $(6))" SYNTH_SEED="$(SYNTH_SEED_$(7))" $(SYNTH_TOOL) $(SYNTH_SCRIPT) $(1) $(2) $(3) syn/constraints.sdc $(4) $(5) > $(3)/synth.log 2>&1 \
	  || { tail -20 $(3)/synth.log; echo "synth: failed, see $(3)/synth.log"; exit 1; }
	@grep -E '^Note: \[FLOW-04[0-26]\]' $(3)/synth.log
	@python3 tools/cells_per_instance.py $(3)/$(1).v $(3)/cells.rpt $(1) | tee $(3)/cells_per_instance.txt
endef

# -----------------------------------------------------------------------------
# Layout (laypnr under OpenROAD-flow-scripts)
# -----------------------------------------------------------------------------
# $(PNR_RUN) config netlist work_folder [flow target ...]
PNR_RUN      = tools/pnr.sh

# -----------------------------------------------------------------------------
# Equivalence (eqcheck) and gate-level runs (Poppy)
# -----------------------------------------------------------------------------
# $(EQUIV_UNITS) netlist filelist out_folder parameters
# $(EQUIV_ROUTED) routed_netlist synthesized_netlist passed_file out_folder
# $(GATE_RUN) netlist out_folder
EQUIV_UNITS  = tools/equiv_units.py
EQUIV_ROUTED = tools/equiv_routed.sh
GATE_RUN     = tools/gate.sh
