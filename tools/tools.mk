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
PNR_RESULTS = $(PNR_WORK)/flow/results/asap7/unv_top/base
PNR_LOGS = $(PNR_WORK)/flow/logs/asap7/unv_top/base

# Place and route under the stock flow, from the synthesized netlist
.PHONY: pnr-layout pnr-equivalence
pnr-layout:
	$(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	  WORK_HOME=$(PNR_WORK)/flow OPENROAD_EXE=/usr/local/bin/laypnr \
	  SYNTH_NETLIST_FILES=$(PNR_WORK)/synth/unv_top.v

# Routed netlist against the RTL; eqcheck wants its inputs one folder below its working folder
pnr-equivalence:
	rm -rf $(PNR_WORK)/eq
	mkdir -p $(PNR_WORK)/eq/in
	gatesyn ref --top unv_top -DUNV_RAM_MACROS $(addprefix --blackbox ,$(MACROS)) \
	  -f rtl/unv_models.f -f rtl/unv_pnr.f -o $(PNR_WORK)/eq/in/ref.v \
	  --findings $(PNR_WORK)/eq/in/ref.findings
	cp $(PNR_RESULTS)/6_final.v $(PNR_WORK)/eq/in/net.v
	printf '%s\n' "input_paths:" "  - ['in/ref.v', 'in/ref.v.boxes']" \
	  "  - ['in/net.v', 'in/ref.v.boxes']" "verilog_design1_top: 'unv_top'" \
	  "verilog_design2_top: 'unv_top'" \
	  "liberty_files: [$(subst $(eval) ,$(comma) ,$(foreach lib,$(STD_LIBS),'$(lib)'))]" \
	  "mode: replace" "golden_x: free" "coarse_cells: true" "clock: ['clk']" \
	  "budget_wall_s: 1800" "report_json: 'report.json'" "log_file: 'eqcheck.log'" \
	  > $(PNR_WORK)/eq/job.yaml
	cd $(PNR_WORK)/eq && eqcheck --config job.yaml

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
