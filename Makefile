BUILD ?= build
JOBS ?= $(shell nproc)
BUILD_JOBS ?= 0  # compile jobs of a Verilator build, 0 for a quarter of JOBS
SEED ?= 1

all: lint test elab

include tools/tools.mk

BUILDS = full pnr formal
TOP = unv_top

# The place-and-route build is checked with the SRAM macros in place
LINT_SOURCES_full = -f rtl/unv_full.f
LINT_SOURCES_pnr = -DUNV_RAM_MACROS -f rtl/unv_models.f -f rtl/unv_pnr.f
LINT_SOURCES_formal = -f rtl/unv_formal.f

.PHONY: all lint lint-format test test-sim elab coverage model formal mutants mutants-ci synth pnr pnr-one \
        gates clean

# LINT
lint: $(addprefix lint-verilator-,$(BUILDS)) $(addprefix lint-slang-,$(BUILDS)) lint-format

lint-verilator-%:
	verilator --lint-only -Wall --top-module $(TOP) rtl/lint_waivers.vlt \
	  $(LINT_SOURCES_$*) -f rtl/unv_chk.f

lint-slang-%:
	slang --quiet -Werror --top $(TOP) $(LINT_SOURCES_$*) -f rtl/unv_chk.f

# Every shipped RTL, interface, model and checker file in Verible's format
FORMAT_SOURCES = $(sort $(shell find rtl -name '*.sv'))

lint-format:
	@status=0; for file in $(FORMAT_SOURCES); do \
	  verible-verilog-format --verify $$file > /dev/null 2>&1 || \
	    { echo "not in Verible's format: $$file"; status=1; }; \
	done; \
	echo "$(words $(FORMAT_SOURCES)) files checked for format"; exit $$status

# TESTS
test:
	python3 scripts/run_tests.py --build $(BUILD) -j $(JOBS) --seed $(SEED) --sim 'sim=$(SIM_RUN)' \
	  --random-start '$(SIM_RANDOM_START)'

# The simulator's runs alone, for CI, where make coverage makes the Verilator runs
test-sim:
	python3 scripts/run_tests.py --build $(BUILD) -j $(JOBS) --seed $(SEED) --sim 'sim=$(SIM_RUN)' \
	  --random-start '$(SIM_RANDOM_START)' --no-verilator

# COVERAGE
# Every unit and top-level test in Verilator with line and user coverage, then the report
coverage:
	rm -rf $(BUILD)/coverage/tests/verilator
	python3 scripts/run_tests.py --build $(BUILD)/coverage -j $(JOBS) --seed $(SEED) --coverage \
	  --build-jobs $(BUILD_JOBS); \
	  tests=$$?; python3 scripts/coverage.py --build $(BUILD)/coverage \
	  --annotate $(BUILD)/coverage/annotate; report=$$?; \
	  [ $$tests -eq 0 ] && [ $$report -eq 0 ]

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
	python3 scripts/mutants.py run --build $(BUILD)/mutants --sim 'sim=$(SIM_RUN)' -j $(JOBS)

mutants-ci:
	python3 scripts/mutants.py run --build $(BUILD)/mutants --sim 'sim=$(SIM_RUN)' -j $(JOBS) \
	  --enabled dv/mutants/enabled.txt

# SYNTHESIS AND LAYOUT
synth:
	@mkdir -p $(BUILD)/synth
	$(SYNTH_BY_UNIT) rtl/unv_full.f $(BUILD)/synth > $(BUILD)/synth/synth.log 2>&1; \
	  status=$$?; tail -n 12 $(BUILD)/synth/synth.log; exit $$status
	$(SYNTH_REPORT) $(BUILD)/synth $(BUILD)/synth/synth.log

# Layout of the reduced build, unit by unit: every unit, PNR_JOBS at a time and the largest
# first, or the one unit that UNIT names. Each unit's output goes to its own log, and the run
# fails if any unit fails its layout check or its equivalence proof.
PNR_UNITS = unv_xlat unv_cmd unv_dma unv_buf unv_pi unv_fetch unv_cpl unv_fw unv_irq \
            unv_doorbell unv_regs unv_arb
PNR_JOBS ?= 2
PNR_SELECTED = $(or $(UNIT),$(PNR_UNITS))

pnr: pnr-synth
	@for unit in $(PNR_SELECTED); do \
	  case " $(PNR_UNITS) " in *" $$unit "*) ;; \
	  *) echo "$$unit is not a unit of the reduced build ($(PNR_UNITS))"; exit 1;; esac; \
	done
	@mkdir -p $(PNR_WORK)/units
	@rm -f $(addprefix $(PNR_WORK)/units/,$(addsuffix .status,$(PNR_SELECTED)))
	-@$(MAKE) --no-print-directory -k -j $(PNR_JOBS) $(addprefix pnr-unit-,$(PNR_SELECTED))
	@status=0; for unit in $(PNR_SELECTED); do \
	  log=$(PNR_WORK)/units/$$unit.log; code=$$(cat $(PNR_WORK)/units/$$unit.status 2>/dev/null); \
	  if [ "$$code" = 0 ]; then echo "PASS  $$unit"; \
	  else echo "FAIL  $$unit (exit $${code:-none}, $$log)"; status=1; \
	    grep -E '^FAIL|Verdict|Error [0-9]' $$log | sed -e 's/^/        /' | head -n 20; fi; \
	done; exit $$status

pnr-unit-%:
	@echo "layout of $* started, log in $(PNR_WORK)/units/$*.log"
	@$(MAKE) --no-print-directory -j 1 pnr-one UNIT=$* > $(PNR_WORK)/units/$*.log 2>&1; \
	  code=$$?; echo $$code > $(PNR_WORK)/units/$*.status; \
	  echo "layout of $* ended with exit $$code"

# The equivalence check runs even when the layout check fails, and either failure fails
pnr-one:
	$(MAKE) pnr-layout UNIT=$(UNIT)
	status=0; \
	python3 scripts/pnr_check.py $(PNR_LOGS) $(PNR_REPORTS) --figures $(PNR_WORK)/$(UNIT).json \
	  || status=1; \
	$(MAKE) pnr-equivalence UNIT=$(UNIT) || status=1; \
	exit $$status

clean:
	rm -rf $(BUILD)
