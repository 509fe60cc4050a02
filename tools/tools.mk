# Simulator: compiles and runs one test; the runner fills in the braces
SIM_RUN = poppy sim --timescale 1ns/1ps --cache {cache} -f {files} --top {top} --seed {seed} {plusargs}
SIM_RANDOM_START = --two-state=random:{seed} --two-state-module {module}

# Synthesis lint of the full build, with the macro models read as trusted sources
ELAB_MODELS = $(shell sed -e 's|//.*||' rtl/unv_models.f)
ELAB = gatesyn lint --top unv_top --rules chip --no-latches -DUNV_RAM_MACROS \
       $(addprefix --ours ,$(ELAB_MODELS)) -f rtl/unv_full.f

# Synthesis: file list, output folder; by unit for the timing report, flat for layout
SYNTH_THREADS ?= 2
SYNTH = NUM_CORES=$(SYNTH_THREADS) gatesyn tools/synth.tcl
SYNTH_BY_UNIT = SYNTH_BY_UNIT=1 $(SYNTH)
SYNTH_REPORT = python3 tools/synth_report.py

# SRAM macros, black boxes for the equivalence reference
MACROS = fakeram7_256x256 fakeram7_64x256 fakeram_256x128 fakeram_256x64 fakeram7_256x32 \
         fakeram7_128x64 fakeram7_2048x39 fakeram_512x8 fakeregfile_128x64 fakeregfile_64x64 \
         fakeregfile_32x46
STD_LIBS = $(wildcard $(addprefix $(FLOW_HOME)/platforms/asap7/lib/NLDM/asap7sc7p5t_, \
           AO_RVT_SS_nldm_*.lib.gz INVBUF_RVT_SS_nldm_*.lib.gz OA_RVT_SS_nldm_*.lib.gz \
           SIMPLE_RVT_SS_nldm_*.lib.gz SEQ_RVT_SS_nldm_*.lib))

comma = ,
PNR_WORK = $(abspath $(BUILD))/pnr
PNR_NETLIST = $(PNR_WORK)/synth/unv_top.v
PNR_RESULTS = $(PNR_WORK)/flow/results/asap7/$(UNIT)/base
PNR_LOGS = $(PNR_WORK)/flow/logs/asap7/$(UNIT)/base
PNR_REPORTS = $(PNR_WORK)/flow/reports/asap7/$(UNIT)/base
PNR_CORES ?= 4

# Reduced build, flat but for the units, so that one netlist serves each unit
.PHONY: pnr-synth
pnr-synth: $(PNR_NETLIST)
PNR_SOURCES = $(shell sed -e 's|//.*||' rtl/unv_full.f) rtl/unv_pnr.f rtl/unv_full.f \
              syn/unv_top.sdc tools/synth.tcl
$(PNR_NETLIST): $(PNR_SOURCES)
	mkdir -p $(PNR_WORK)/synth
	git rev-parse --short HEAD > $(PNR_WORK)/synth/commit
	SYNTH_KEEP_UNITS=1 $(SYNTH) rtl/unv_pnr.f $(PNR_WORK)/synth > $(PNR_WORK)/synth/synth.log 2>&1; \
	  status=$$?; tail -n 5 $(PNR_WORK)/synth/synth.log; exit $$status

# Place and route under the stock flow, from the synthesized netlist. The flow redoes every
# stage on each call unless the copied netlist and constraints are given to make as old, so
# PNR_RESUME=1 goes on from the last finished stage.
PNR_OLD = $(if $(PNR_RESUME),-o $(PNR_RESULTS)/1_2_yosys.v -o $(PNR_RESULTS)/1_2_yosys.sdc)

.PHONY: pnr-layout pnr-equivalence
pnr-layout: $(PNR_NETLIST)
	$(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk UNIT=$(UNIT) \
	  WORK_HOME=$(PNR_WORK)/flow OPENROAD_EXE=/usr/local/bin/laypnr NUM_CORES=$(PNR_CORES) \
	  SYNTH_NETLIST_FILES=$(PNR_NETLIST) $(PNR_OLD)

# Routed netlist against the RTL; eqcheck wants its inputs one folder below its working folder.
# For one unit, the other units of the Makefile's PNR_UNITS are black boxes in the reference,
# and the candidate is the synthesized top module around the routed unit.
# unv_irq reads its two RAMs of 9 entries (admin and 8 I/O queues) with a 4-bit index, which
# gives x past the end in the RTL. With golden_x: free the netlist would have to agree with
# every value of that x, and the proof ends with no answer, so there the x may be any value.
EQ_GOLDEN_X_unv_irq = dont_care
EQ_GOLDEN_X = $(or $(EQ_GOLDEN_X_$(UNIT)),free)
EQ_BOXES = $(MACROS) $(filter-out $(UNIT),$(PNR_UNITS))
EQ_WORK = $(PNR_WORK)/eq/$(UNIT)

pnr-equivalence:
	rm -rf $(EQ_WORK)
	mkdir -p $(EQ_WORK)/in
	gatesyn ref --top unv_top -DUNV_RAM_MACROS $(addprefix --blackbox ,$(EQ_BOXES)) \
	  -f rtl/unv_models.f -f rtl/unv_pnr.f -o $(EQ_WORK)/in/ref.v \
	  --findings $(EQ_WORK)/in/ref.findings
	awk '/^module unv_top[ (]/,/^endmodule/' $(PNR_NETLIST) > $(EQ_WORK)/in/net.v
	test -s $(EQ_WORK)/in/net.v
	cat $(PNR_RESULTS)/6_final.v >> $(EQ_WORK)/in/net.v
	printf '%s\n' "input_paths:" "  - ['in/ref.v', 'in/ref.v.boxes']" \
	  "  - ['in/net.v', 'in/ref.v.boxes']" "verilog_design1_top: 'unv_top'" \
	  "verilog_design2_top: 'unv_top'" \
	  "liberty_files: [$(subst $(eval) ,$(comma) ,$(foreach lib,$(STD_LIBS),'$(lib)'))]" \
	  "mode: replace" "golden_x: $(EQ_GOLDEN_X)" "coarse_cells: true" "clock: ['clk']" \
	  "hints: ['$(PNR_WORK)/synth/stages']" \
	  "budget_wall_s: 1800" "report_json: 'report.json'" "log_file: 'eqcheck.log'" \
	  > $(EQ_WORK)/job.yaml
	cd $(EQ_WORK) && eqcheck --config job.yaml

# Gate-level tests of the synthesized reduced build, from unknown register values; the cells
# run without their timing, and each test must end with its pass line
GATES_WORK = $(abspath $(BUILD))/gates
GATE_CELLS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_TT_*.v) \
             $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
GATE_TESTS ?= reset_idle init_sequence prp_4k

# The testbench sets the feature parameters, which the netlist has built in with every
# feature on; the copy of the netlist takes them and leaves them unread
GATE_PARAMS = parameter bit SGL_EN = 1, PI_EN = 1, WRR_EN = 1, parameter int RD_PAUSE_UNITS = 1
.PHONY: gates
gates: $(PNR_NETLIST)
	mkdir -p $(GATES_WORK)
	sed -e 's/^module unv_top(/module unv_top #($(GATE_PARAMS)) (/' \
	  $(PNR_NETLIST) > $(GATES_WORK)/unv_top.v
	grep -q '^module unv_top #(parameter bit SGL_EN' $(GATES_WORK)/unv_top.v
	@status=0; for test in $(GATE_TESTS); do \
	  log=$(GATES_WORK)/$$test.log; \
	  poppy sim --timescale 1ns/1ps -nospecify --cache $(GATES_WORK)/cache \
	    -f dv/gates/files.f $(GATE_CELLS) $(GATES_WORK)/unv_top.v --top tb_top --seed 1 \
	    +test=$$test +seed=1 +max_cycles=400000 > $$log 2>&1; code=$$?; \
	  if [ $$code -eq 0 ] && grep -q '^TEST PASSED' $$log; then echo "PASS  gates/$$test"; \
	  else echo "FAIL  gates/$$test (exit $$code, $$log)"; status=1; fi; \
	done; exit $$status

# Every team tool must be on PATH
.PHONY: tool-check
tool-check:
	@status=0; for tool in gatesyn poppy laypnr eqcheck; do \
	  command -v $$tool > /dev/null || { echo "MISSING TOOL: $$tool"; status=1; }; \
	done; exit $$status
	@gatesyn --version | tail -n 1
	@poppy --version
	@laypnr -version
	@eqcheck --version
