# =============================================================================
# Makefile : lint, test, elaboration, synthesis and mutant runs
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

# Units whose mutant rows run; a unit joins once its own tests pass
MUTANT_UNITS ?= afe ddc regs common seq engine acq axi steer stolt fft dma comp health
UNIT         ?=

include tools/tools.mk

.PHONY: all lint test test-long test-random-long test-verilator elab formal synth mutants mutant-units clean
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
# Elaboration check
# -----------------------------------------------------------------------------
elab: $(addprefix elab-,$(RUN_BUILDS))

elab-%:
	$(ELAB_RUN) $(TOP) $(FILELIST_$*) $(OUT)/elab/$*.log $(PARAMS_$*)

# -----------------------------------------------------------------------------
# Formal (SymbiYosys, each task within FORMAL_TIMEOUT seconds)
# -----------------------------------------------------------------------------
FORMAL_TASKS   := corner_turn:rd4 corner_turn:wr4 corner_turn:rd2 corner_turn:wr2 \
                  corner_turn:rd4_cover slot_table:prove slot_table:cover
FORMAL_TIMEOUT ?= 240

formal:
	FORMAL_OUT=$(OUT)/formal FORMAL_TIMEOUT=$(FORMAL_TIMEOUT) formal/run_proofs.sh $(FORMAL_TASKS)

# -----------------------------------------------------------------------------
# Synthesis
# -----------------------------------------------------------------------------
synth:
	$(call SYNTH_RUN,$(SYNTH_TOP),$(SYNTH_LIST),$(OUT)/synth/$(SYNTH_TOP)-$(SYNTH_BUILD),$(SYNTH_RESET),$(SYNTH_PARAMS))

# -----------------------------------------------------------------------------
# Mutants
# -----------------------------------------------------------------------------
mutants:
	@test -n "$(MUTANT_UNITS)" || { echo "error: MUTANT_UNITS names no unit"; exit 1; }
	MUTANT_OUT=$(OUT)/mutants $(MUTANT_RUN) dv/mutants.tsv $(MUTANT_UNITS)

mutant-units:
	@echo $(MUTANT_UNITS)

clean:
	rm -rf $(OUT)
