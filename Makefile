# =============================================================================
# Makefile : lint, test, elaboration, synthesis, layout and mutant runs
# =============================================================================
# The commands of the simulator and synthesis tools are in tools/tools.mk

SHELL        := /bin/bash
.SHELLFLAGS  := -euo pipefail -c

TOP          := rdg_top
OUT          := build
MACRO_LIST   := rtl/macros/macros.f

# -----------------------------------------------------------------------------
# Builds
# -----------------------------------------------------------------------------
BUILDS       := default noopt layout
BUILD        ?=
RUN_BUILDS   := $(if $(BUILD),$(BUILD),$(BUILDS))

FILELIST_default := rtl/rdg.f
FILELIST_noopt   := rtl/rdg_noopt.f
FILELIST_layout  := rtl/rdg_layout.f

PARAMS_default   := NUM_LANES=4 FFT_MAX_LOG2=10 HEALTH_EN=1 SINC_EN=1 COMPOUND_EN=1
PARAMS_noopt     := NUM_LANES=4 FFT_MAX_LOG2=10 HEALTH_EN=0 SINC_EN=0 COMPOUND_EN=0
PARAMS_layout    := NUM_LANES=2 FFT_MAX_LOG2=9 HEALTH_EN=1 SINC_EN=1 COMPOUND_EN=1

$(foreach build,$(RUN_BUILDS),$(if $(filter $(build),$(BUILDS)),,$(error unknown BUILD '$(build)', use one of: $(BUILDS))))

# Synthesis of one build, or of any top given by SYNTH_TOP and SYNTH_LIST
SYNTH_BUILD  := $(if $(BUILD),$(BUILD),default)
SYNTH_TOP    ?= $(TOP)
SYNTH_LIST   ?= $(FILELIST_$(SYNTH_BUILD))
SYNTH_PARAMS ?= $(PARAMS_$(SYNTH_BUILD))
SYNTH_RESET  ?= i_rst_n

# Units whose module borders the layout build keeps through synthesis, so that
# each is proved alone against its RTL: the instances of rdg_top and the
# sub-units of the engine (the layout build has the compounder, so no image
# output). The Stolt interpolator gave no answer as one proof and its lanes as
# two, so the lanes and their sine, reciprocal and divider units are kept
# as well. The default and no-option builds optimize across the borders.
KEPT_UNITS   := rdg_regs rdg_afe_ingest rdg_health_impulse rdg_ddc rdg_acq_pace \
                rdg_acq_writer rdg_axi_mgr rdg_seq rdg_engine rdg_compounder \
                rdg_dma_rd rdg_dma_wr rdg_fft_align rdg_ch_mask rdg_stolt rdg_steer \
                rdg_fft_engine rdg_stolt_sign rdg_stolt_lane rdg_sincos rdg_recip rdg_divide
KEEP_default :=
KEEP_noopt   :=
KEEP_layout  := $(KEPT_UNITS)
SYNTH_KEEP   ?= $(KEEP_$(SYNTH_BUILD))

# Units whose mutant rows run; a unit joins once its own tests pass
MUTANT_UNITS ?= afe ddc regs common seq engine acq axi steer stolt fft dma comp health
UNIT         ?=

include tools/tools.mk

.PHONY: all lint test test-long test-random-long test-verilator coverage elab formal synth pnr mutants mutant-units planted clean
all: lint test elab

# -----------------------------------------------------------------------------
# Lint (Verilator and slang)
# -----------------------------------------------------------------------------
lint: $(addprefix lint-,$(RUN_BUILDS))

lint-%:
	@test -f $(FILELIST_$*) || { echo "error: file list $(FILELIST_$*) of build $* is missing"; exit 1; }
	@command -v verilator >/dev/null || { echo "error: verilator is not on PATH"; exit 1; }
	@command -v slang >/dev/null || { echo "error: slang is not on PATH"; exit 1; }
	verilator --lint-only -Wall --top-module $(TOP) $(addprefix -G,$(PARAMS_$*)) \
	  -f $(FILELIST_$*) -f $(MACRO_LIST)
	slang --quiet --top $(TOP) $(addprefix -G,$(PARAMS_$*)) -f $(FILELIST_$*) -f $(MACRO_LIST)
	@echo "lint: build $* clean"

# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
test:
	python3 scripts/regmap.py --check
	TEST_OUT=$(OUT)/test $(TEST_RUN) $(UNIT)

# Long runs (throughput at 64 x 512), outside CI
test-long:
	TEST_OUT=$(OUT)/test-long $(TEST_RUN) dv/tests/long/top_long.list

# More seeds of the random top-level test, outside CI
test-random-long:
	TEST_OUT=$(OUT)/test-random-long $(TEST_RUN) dv/tests/long/random_long.list

# The same test lists under Verilator, for line and branch coverage
VERILATOR_LISTS = $(if $(UNIT),dv/units/$(UNIT)/tests.list,$(wildcard dv/units/*/tests.list) $(wildcard dv/tests/*.list))

test-verilator:
	TEST_OUT=$(OUT)/verilator scripts/run_verilator.sh $(VERILATOR_LISTS)

# -----------------------------------------------------------------------------
# Coverage (line and branch of rtl/, and the test plan's cover points)
# -----------------------------------------------------------------------------
# Every unit list and the test lists of make test, under Verilator. The
# figures and their limits are judged by scripts/coverage.py, and the
# waivers with their reasons are in dv/coverage_waivers.txt.
COVERAGE_LISTS = $(wildcard dv/units/*/tests.list) $(wildcard dv/tests/*.list)

coverage:
	status=0; COVERAGE=1 TEST_OUT=$(OUT)/coverage scripts/run_verilator.sh $(COVERAGE_LISTS) || status=1; \
	python3 scripts/coverage.py $(OUT)/coverage/run dv/coverage_waivers.txt \
	  --report $(OUT)/coverage/summary.txt || status=1; \
	exit $$status

# -----------------------------------------------------------------------------
# Elaboration check
# -----------------------------------------------------------------------------
elab: $(addprefix elab-,$(RUN_BUILDS))

elab-%:
	$(ELAB_RUN) $(TOP) $(FILELIST_$*) $(OUT)/elab/$*.log $(PARAMS_$*)

# -----------------------------------------------------------------------------
# Formal (SymbiYosys, each task within FORMAL_TIMEOUT seconds)
# -----------------------------------------------------------------------------
FORMAL_TASKS   := rob:oracle rob:progress \
                  corner_turn:rd4 corner_turn:wr4 corner_turn:rd2 corner_turn:wr2 \
                  corner_turn:rd4_progress corner_turn:wr4_progress \
                  corner_turn:rd2_progress corner_turn:wr2_progress \
                  corner_turn:rd4_cover rob:cover slot_table:prove slot_table:cover
FORMAL_TIMEOUT ?= 900

formal:
	FORMAL_OUT=$(OUT)/formal FORMAL_TIMEOUT=$(FORMAL_TIMEOUT) formal/run_proofs.sh $(FORMAL_TASKS)

# -----------------------------------------------------------------------------
# Synthesis
# -----------------------------------------------------------------------------
synth:
	$(call SYNTH_RUN,$(SYNTH_TOP),$(SYNTH_LIST),$(OUT)/synth/$(SYNTH_TOP)-$(SYNTH_BUILD),$(SYNTH_RESET),$(SYNTH_PARAMS),$(SYNTH_KEEP),$(SYNTH_BUILD))

# -----------------------------------------------------------------------------
# Layout of the layout build (synthesis, then the router), outside CI
# -----------------------------------------------------------------------------
# PNR_NETLIST names a netlist to lay out instead of synthesizing one, and
# PNR_TARGET a stage target of the flow. A second call goes on from the last
# stage that finished while the netlist is the same.
PNR_CONFIG   := syn/layout/config.mk
PNR_SYNTH    := $(OUT)/synth/$(TOP)-layout
PNR_NETLIST  ?= $(PNR_SYNTH)/$(TOP).v
PNR_WORK     := $(OUT)/pnr
PNR_TARGET   ?=
PNR_RESULTS  := reports/ihp-sg13g2/$(TOP)/base

pnr:
ifeq ($(origin PNR_NETLIST),file)
	$(call SYNTH_RUN,$(TOP),$(FILELIST_layout),$(PNR_SYNTH),$(SYNTH_RESET),$(PARAMS_layout),$(KEEP_layout),layout)
endif
	@test -f $(dir $(PNR_NETLIST))cells_per_instance.txt || { echo "error: no cells_per_instance.txt beside $(PNR_NETLIST)"; exit 1; }
	@mkdir -p $(PNR_WORK)
	$(PNR_RUN) $(PNR_CONFIG) $(PNR_NETLIST) $(PNR_WORK) $(PNR_TARGET) > $(PNR_WORK)/flow.log 2>&1 \
	  || { tail -20 $(PNR_WORK)/flow.log; echo "pnr: failed, see $(PNR_WORK)/flow.log"; exit 1; }
	python3 scripts/pnr_report.py $(PNR_WORK)/$(PNR_RESULTS) $(PNR_WORK)/logs/ihp-sg13g2/$(TOP)/base \
	  $(dir $(PNR_NETLIST))cells_per_instance.txt | tee $(PNR_WORK)/pnr_report.txt

# -----------------------------------------------------------------------------
# Equivalence and gate level of the layout build, outside CI
# -----------------------------------------------------------------------------
# equiv-synth proves the synthesized netlist unit by unit against the RTL and
# writes a summary line for every unit. equiv proves the routed netlist of make
# pnr against the synthesized netlist that it was laid out from, once that
# netlist has passed equiv-synth. gate runs the synthesized netlist in the
# simulator.
GATE_BUILD     := layout
GATE_SYNTH     := $(OUT)/synth/$(TOP)-$(GATE_BUILD)
GATE_NETLIST   ?= $(GATE_SYNTH)/$(TOP).v
GATE_KEPT      := $(GATE_SYNTH)/kept_units.txt
GATE_SOURCES   := $(FILELIST_$(GATE_BUILD)) $(shell grep -v '^[-+]' $(FILELIST_$(GATE_BUILD)) 2>/dev/null) \
                  syn/constraints.sdc $(SYNTH_SCRIPT) $(GATE_KEPT)
ROUTED_NETLIST ?= $(OUT)/pnr/results/ihp-sg13g2/$(TOP)/base/6_final.v
EQUIV_SYNTH    := $(OUT)/equiv/synth
EQUIV_PASSED   := $(EQUIV_SYNTH)/passed.txt

.PHONY: equiv equiv-synth gate FORCE

# The list of kept units is rewritten only when it changes, so that a new
# list synthesizes again and an unchanged one does not
$(GATE_KEPT): FORCE
	@mkdir -p $(@D)
	@echo '$(KEEP_$(GATE_BUILD))' | cmp -s - $@ || echo '$(KEEP_$(GATE_BUILD))' > $@

$(GATE_SYNTH)/$(TOP).v: $(GATE_SOURCES)
	SYNTH_THREADS=$${SYNTH_THREADS:-4} $(MAKE) synth BUILD=$(GATE_BUILD)

equiv-synth: $(GATE_SYNTH)/$(TOP).v
	$(EQUIV_UNITS) $(GATE_SYNTH)/$(TOP).v $(FILELIST_$(GATE_BUILD)) $(EQUIV_SYNTH) $(PARAMS_$(GATE_BUILD))

$(EQUIV_PASSED): $(GATE_SYNTH)/$(TOP).v
	$(MAKE) equiv-synth

equiv: $(EQUIV_PASSED)
	@test -f $(ROUTED_NETLIST) || { echo "error: no routed netlist $(ROUTED_NETLIST), run make pnr first"; exit 1; }
	$(EQUIV_ROUTED) $(ROUTED_NETLIST) $(GATE_SYNTH)/$(TOP).v $(EQUIV_PASSED) $(OUT)/equiv/routed

gate: $(GATE_NETLIST)
	$(GATE_RUN) $(GATE_NETLIST) $(OUT)/gate

# -----------------------------------------------------------------------------
# Mutants
# -----------------------------------------------------------------------------
mutants:
	@test -n "$(MUTANT_UNITS)" || { echo "error: MUTANT_UNITS names no unit"; exit 1; }
	MUTANT_OUT=$(OUT)/mutants $(MUTANT_RUN) dv/mutants.tsv $(MUTANT_UNITS)

mutant-units:
	@echo $(MUTANT_UNITS)

# Planted faults of the testbench checks, outside CI
planted:
	MUTANT_OUT=$(OUT)/planted $(MUTANT_RUN) dv/planted_faults.tsv tb

clean:
	rm -rf $(OUT)
