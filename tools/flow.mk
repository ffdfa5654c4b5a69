# Simulator and synthesis commands of the flow, included by the Makefile

# Simulator: compile and run in one step. Each run takes one thread, because
# the test pool already keeps a run on every core, and under that load poppy's
# own threads cost up to four times the processor time of one thread.
SIM_BUILD =
SIM_THREADS ?= --threads 1 --build-threads 1
SIM_RUN = poppy sim $(SIM_THREADS) --timescale 1ns/1ps -f {files} --top {top} --seed {seed} {random_init} {plusargs}
SIM_RANDOM_INIT = --two-state=random:{seed} --two-state-module {module}
SIM_COMPILE = poppy sim $(SIM_THREADS) --lint-only --timescale 1ns/1ps -f {files} --top {top}
SIM_FAIL_PATTERN = ^(ERROR|FATAL)\b

# Synthesis lint of a whole build: $(call SYN_LINT,top,file list,trusted model files)
SYN_LINT = gatesyn lint --top $(1) --rules chip --no-latches $(foreach model,$(3),--ours $(model)) -f $(2)

# Synthesis of TOP into SYNTH_DIR by tools/syn.tcl
SYNTH = gatesyn tools/syn.tcl

# Versions for the README
FLOW_VERSIONS = gatesyn --version; poppy --version; laypnr -version 2>/dev/null | head -1; eqcheck --version 2>/dev/null | head -1

# Layout of one unit by the OpenROAD flow scripts, with laypnr in place of
# openroad and the netlist of gatesyn: $(call PNR_FLOW,unit,netlist,work folder)
PNR_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath syn/config.mk) \
	DESIGN_NAME=$(1) WORK_HOME=$(abspath $(3)) SYNTH_NETLIST_FILES=$(abspath $(2)) \
	OPENROAD_EXE=$(shell command -v laypnr) NUM_CORES=$(PNR_CORES) finish

# Equivalence of a routed netlist with the reference that synthesis wrote.
# eqcheck runs in the job's own folder and reads its inputs from in/ below it.
#   $(call EQUIV_JOB,top,job file) and $(call EQUIV_RUN,folder)
eqcheck_comma := ,
eqcheck_space := $(eqcheck_comma:,=) $(eqcheck_comma:,=)
EQUIV_LIBS = $(subst $(eqcheck_space),$(eqcheck_comma)$(eqcheck_space),$(strip $(foreach lib,$(SYNTH_LIBS),'$(lib)')))
EQUIV_JOB = printf '%s\n' "input_paths:" "  - ['in/ref.v', 'in/ref.v.boxes']" "  - ['in/net.v', 'in/ref.v.boxes']" \
	"verilog_design1_top: '$(1)'" "verilog_design2_top: '$(1)'" "liberty_files: [$(EQUIV_LIBS)]" \
	"mode: replace" "golden_x: free" "coarse_cells: true" "clock: ['i_clk']" "hints: ['in/stages']" \
	"report_json: 'report.json'" "budget_wall_s: 3600" > $(2)
EQUIV_RUN = (cd $(1) && eqcheck --config job.yaml > eqcheck.log 2>&1)

# Gate-level simulation with the ASAP7 cell models and no timing
GLS_CELL_MODELS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
	$(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
GLS_RUN = poppy sim --threads 2 --timescale 1ns/1ps -nospecify -f {files} --top {top} --seed {seed} {plusargs}
