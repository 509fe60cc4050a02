BUILD ?= build
JOBS ?= $(shell nproc)
SEED ?= 1

all: lint test elab

include tools/tools.mk

BUILDS = full pnr formal
TOP = unv_top

# The place-and-route build is checked with the SRAM macros in place
LINT_SOURCES_full = -f rtl/unv_full.f
LINT_SOURCES_pnr = -DUNV_RAM_MACROS -f rtl/unv_models.f -f rtl/unv_pnr.f
LINT_SOURCES_formal = -f rtl/unv_formal.f

.PHONY: all lint test elab model formal mutants mutants-ci synth pnr clean

# LINT
lint: $(addprefix lint-verilator-,$(BUILDS)) $(addprefix lint-slang-,$(BUILDS))

lint-verilator-%:
	verilator --lint-only -Wall --top-module $(TOP) rtl/lint_waivers.vlt \
	  $(LINT_SOURCES_$*) -f rtl/unv_chk.f

lint-slang-%:
	slang --quiet -Werror --top $(TOP) $(LINT_SOURCES_$*) -f rtl/unv_chk.f

# TESTS
test:
	python3 scripts/run_tests.py --build $(BUILD) -j $(JOBS) --seed $(SEED) --sim 'sim=$(SIM_RUN)' \
	  --random-start '$(SIM_RANDOM_START)'

# SYNTHESIS LINT
elab:
	@mkdir -p $(BUILD)/elab
	$(ELAB) > $(BUILD)/elab/elab.log 2>&1; status=$$?; cat $(BUILD)/elab/elab.log; \
	  if [ $$status -ne 0 ] || grep -q 'ERROR' $(BUILD)/elab/elab.log; then \
	    echo "elab failed"; exit 1; fi

# PROTOCOL MODELS
model:
	bash dv/model/run.sh $(BUILD)/model

# PROOFS
# Two proofs at a time unless JOBS is given
FORMAL_JOBS = $(if $(filter command line environment,$(origin JOBS)),$(JOBS),2)

formal:
	python3 scripts/run_formal.py --build $(BUILD)/formal -j $(FORMAL_JOBS)

# MUTANTS
mutants:
	python3 scripts/mutants.py run --build $(BUILD)/mutants --sim 'sim=$(SIM_RUN)'

mutants-ci:
	python3 scripts/mutants.py run --build $(BUILD)/mutants --sim 'sim=$(SIM_RUN)' \
	  --enabled dv/mutants/enabled.txt

# SYNTHESIS AND LAYOUT
synth:
	@mkdir -p $(BUILD)/synth
	$(SYNTH_BY_UNIT) rtl/unv_full.f $(BUILD)/synth > $(BUILD)/synth/synth.log 2>&1; \
	  status=$$?; tail -n 12 $(BUILD)/synth/synth.log; exit $$status
	$(SYNTH_REPORT) $(BUILD)/synth $(BUILD)/synth/synth.log

pnr:
	$(SYNTH) rtl/unv_pnr.f $(BUILD)/pnr/synth
	$(MAKE) pnr-layout
	python3 scripts/pnr_check.py $(PNR_LOGS)
	$(MAKE) pnr-equivalence

clean:
	rm -rf $(BUILD)
