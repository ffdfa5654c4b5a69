# Realgar-SCL build, lint and test targets

SHELL := /bin/bash
.SHELLFLAGS := -o pipefail -c
PYTHON ?= python3
JOBS ?= $(shell nproc)
BUILD_DIR ?= build

include tools/flow.mk

# Shipped builds, each with rtl/<build>.f listing its files in order
BUILDS ?= rsl_dec_core rsl_top
MACRO_MODELS := $(sort $(wildcard rtl/macros/*.sv))
LINT_WAIVERS := rtl/lint/waivers.vlt
REQUIRE = { test -f $(1) || { echo '$(1) not found'; exit 1; }; }
SLANG_WAIVERS := $(shell sed -n 's|^// slang: \(-W[^ ]*\).*|\1|p' $(LINT_WAIVERS))

# Tests
SIM ?= default
PYTEST_DIRS ?= dv/model sw
# Earlier seconds of each test, so that a clean clone starts the longest work first
TEST_TIMES ?= dv/tests.times
# Wall-clock limits of one test and one build. top_slot48_et has taken 572 s
# and the top testbench's Verilator build 25 minutes on a loaded machine.
TEST_TIMEOUT ?= 900
TEST_BUILD_TIMEOUT ?= 3600
TEST_ONLY ?=

# The generated C++ compiles at -O1 instead of Verilator's -Os. The top
# testbench's model then took 159 s of processor time to compile instead of
# 550 s, and its runs were faster too, with the same coverage data.
VERILATOR_OPTS := --timescale 1ns/1ps -Wno-fatal -Wno-lint -Wno-style -MAKEFLAGS OPT_FAST=-O1
VERILATOR_BUILD = verilator --binary --timing --assert $(VERILATOR_OPTS) -f {files} --top-module {top} -Mdir {build} -o sim -j 2 >/dev/null
VERILATOR_RUN = {build}/sim +verilator+seed+{seed} +verilator+rand+reset+2 {plusargs}
VERILATOR_FAIL_PATTERN = ^%(Error|Fatal)

ifeq ($(SIM),verilator)
  TEST_BUILD = $(VERILATOR_BUILD)
  TEST_RUN = $(VERILATOR_RUN)
  TEST_FAIL_PATTERN = $(VERILATOR_FAIL_PATTERN)
  TEST_COMPILE =
  TEST_RANDOM_INIT =
else
  TEST_BUILD = $(SIM_BUILD)
  TEST_RUN = $(SIM_RUN)
  TEST_FAIL_PATTERN = $(SIM_FAIL_PATTERN)
  TEST_COMPILE = $(SIM_COMPILE)
  TEST_RANDOM_INIT = $(SIM_RANDOM_INIT)
endif

TEST_ARGS = --build '$(TEST_BUILD)' --run '$(TEST_RUN)' --fail-pattern '$(TEST_FAIL_PATTERN)' \
	--random-init '$(TEST_RANDOM_INIT)' \
	--jobs $(JOBS) --timeout $(TEST_TIMEOUT) --build-timeout $(TEST_BUILD_TIMEOUT)

# Synthesis
TOP ?= rsl_dec_core
SYNTH_DIR = $(BUILD_DIR)/synth/$(TOP)
# A unit's synthesis leaves its unbuffered reset to layout. The whole block's
# synthesis times the reset from the block's pin to every register, with the
# buffer trees of nets of 4,096 or more register loads built.
SYNTH_SDC ?= $(if $(filter rsl_top,$(TOP)),syn/constraints.sdc,syn/constraints_synth.sdc)
SYNTH_TREES ?= $(if $(filter rsl_top,$(TOP)),4096)
ASAP7_LIB_DIR ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_LIBS ?= $(addprefix $(ASAP7_LIB_DIR)/,asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
	asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
	asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib) \
	$(patsubst rtl/macros/%.sv,$(ASAP7_LIB_DIR)/%.lib,$(MACRO_MODELS))
SYNTH_PARAMS ?=
SYNTH_EQUIV ?= 0
SYNTH_KEEP ?= $(if $(filter rsl_top,$(TOP)),rsl_host rsl_slot_seq rsl_llr_gather rsl_result_writer \
	rsl_uci_enc rsl_dec_core)

.PHONY: all setup lint test test-times coverage-times elab mutants mutants-draw coverage fer fer-combine fer-pinned synth pnr equiv gls model formal polar-pkg clean

all: lint test elab

setup:
	$(PYTHON) -m pip install --quiet numpy py3gpp==0.6.0 pytest
	command -v rumur >/dev/null || { apt-get update && apt-get install -y rumur; }

# Generators whose committed case files and tables make lint compares with
# their output, one check each
CASE_GENERATORS = $(shell $(PYTHON) scripts/check_cases.py --list)

# Units whose paths from inputs to outputs make lint checks, one check each
PORT_UNITS = $(shell $(PYTHON) scripts/check_port_budgets.py --list)
PORT_CHECK = $(PYTHON) scripts/check_port_budgets.py --out $(BUILD_DIR)/lint/port_budgets

lint:
	$(PYTHON) scripts/run_checks.py --out $(BUILD_DIR)/lint --jobs $(JOBS) \
	  $(foreach build,$(BUILDS), \
	    --check "verilator $(build)" "$(call REQUIRE,rtl/$(build).f) && verilator --lint-only -Wall --timescale 1ns/1ps $(LINT_WAIVERS) $(addprefix -v ,$(MACRO_MODELS)) -f rtl/$(build).f --top-module $(build)" \
	    --check "slang $(build)" "$(call REQUIRE,rtl/$(build).f) && slang --timescale 1ns/1ps -Werror $(SLANG_WAIVERS) --top $(build) -f rtl/$(build).f $(MACRO_MODELS)") \
	  --check "case owners" "test -n '$(CASE_GENERATORS)' && $(PYTHON) scripts/check_cases.py --owners" \
	  $(foreach generator,$(CASE_GENERATORS),--check "cases $(generator)" "$(PYTHON) scripts/check_cases.py $(generator)") \
	  $(foreach unit,$(PORT_UNITS),--check "port paths $(unit)" "$(PORT_CHECK) $(unit)") \
	  --check "port budgets table" "test -n '$(PORT_UNITS)' && $(PORT_CHECK) table"

# COVERAGE_WITH_TEST=1 runs the coverage runs of make coverage in the same
# pool as the tests, and make coverage then only reports on them
COVERAGE_WITH_TEST ?=

test:
	$(if $(COVERAGE_WITH_TEST),rm -f $(COVERAGE_DIR)/tests/*/coverage.dat)
	$(PYTHON) dv/run_tests.py --out $(BUILD_DIR)/tests/$(SIM) $(TEST_ARGS) --times-from $(TEST_TIMES) \
	  $(if $(TEST_ONLY),--only '$(TEST_ONLY)',--pytest $(PYTEST_DIRS)) \
	  $(if $(COVERAGE_WITH_TEST),--beside $(COVERAGE_TEST_ARGS) --log $(COVERAGE_DIR)/tests.log)

# Keeps the last run's times for the next clean clone
test-times:
	test -f $(BUILD_DIR)/tests/$(SIM)/times.tsv
	{ echo '# Generated by make test-times from the times.tsv of a whole make test run'; \
	  grep -v '^#' $(BUILD_DIR)/tests/$(SIM)/times.tsv; } > $(TEST_TIMES)

# Keeps the last coverage run's times for the next clean clone
coverage-times:
	test -f $(COVERAGE_DIR)/tests/times.tsv
	{ echo '# Generated by make coverage-times from the times.tsv of a whole make coverage run'; \
	  grep -v '^#' $(COVERAGE_DIR)/tests/times.tsv; } > $(COVERAGE_TIMES)

elab:
	$(PYTHON) scripts/run_checks.py --out $(BUILD_DIR)/elab --jobs $(JOBS) \
	  $(foreach build,$(BUILDS), \
	    --check "elab $(build)" "$(call REQUIRE,rtl/$(build).f) && $(call SYN_LINT,$(build),rtl/$(build).f,$(MACRO_MODELS))")

# MUTANT_IDS runs only those rows, e.g. make mutants MUTANT_IDS="m401 m402"
mutants:
	$(PYTHON) dv/mutants/mutants.py run --out $(BUILD_DIR)/mutants/$(SIM) $(TEST_ARGS) \
	  --compile '$(TEST_COMPILE)' $(if $(MUTANT_IDS),--only '$(MUTANT_IDS)') \
	  --times-from $(BUILD_DIR)/tests/$(SIM)/times.tsv --baselines-from $(BUILD_DIR)/tests/$(SIM)/results.tsv

# Appends new rows for UNITS, e.g. make mutants-draw UNITS="rsl_fifo" COUNT=2 SEED=1
mutants-draw:
	$(PYTHON) dv/mutants/mutants.py draw --units "$(UNITS)" --count $(COUNT) --seed $(SEED)

# Earlier seconds of each Verilator build and run, kept apart from the test
# times because the names are the same
COVERAGE_TIMES ?= dv/coverage.times

# Line and branch coverage of rtl/rsl_top.f over the test list in Verilator,
# with the cover points of dv/cover bound into every testbench holding their units
COVERAGE_DIR = $(BUILD_DIR)/coverage
COVERAGE_TIMEOUT ?= 900
# Compiler jobs of one build, and the slots of JOBS it holds. A build spends
# much of its time in single-threaded verilation and linking, so it holds fewer
# slots than it has jobs. At most twice JOBS compilers then run at once, each of
# up to about 1 GB.
COVERAGE_BUILD_JOBS ?= $(shell echo $$(( $(JOBS) > 1 ? $(JOBS) / 2 : 1 )))
COVERAGE_BUILD_SLOTS ?= $(shell echo $$(( $(JOBS) > 3 ? $(JOBS) / 4 : 1 )))
COVERAGE_BUILD = verilator --binary --timing --assert $(VERILATOR_OPTS) --coverage-line --coverage-user \
	-f {files} $$($(PYTHON) scripts/coverage.py cover-files {files}) --top-module {top} -Mdir {build} -o sim -j $(COVERAGE_BUILD_JOBS) >/dev/null
COVERAGE_RUN = $(VERILATOR_RUN) +verilator+coverage+file+{work}/coverage.dat
SUMMARY_LINE = ^[0-9]+ passed, [0-9]+ failed$$

COVERAGE_TEST_ARGS = --out $(COVERAGE_DIR)/tests --build '$(COVERAGE_BUILD)' --run '$(COVERAGE_RUN)' \
	--fail-pattern '$(VERILATOR_FAIL_PATTERN)' --jobs $(JOBS) --timeout $(COVERAGE_TIMEOUT) --build-timeout 3600 \
	--build-slots $(COVERAGE_BUILD_SLOTS) --times-from $(COVERAGE_TIMES) \
	--times-from $(BUILD_DIR)/tests/default/times.tsv --times-from $(TEST_TIMES) \
	$(if $(TEST_ONLY),--only '$(TEST_ONLY)')

# Old coverage files are removed before every run, so that a report never
# reads a file that this run's tests did not write
coverage:
ifeq ($(COVERAGE_WITH_TEST),)
	mkdir -p $(COVERAGE_DIR)/tests && rm -f $(COVERAGE_DIR)/tests/*/coverage.dat
	$(PYTHON) dv/run_tests.py $(COVERAGE_TEST_ARGS) | tee $(COVERAGE_DIR)/tests.log | grep --line-buffered -Ev '$(SUMMARY_LINE)' || true
else
	@$(call REQUIRE,$(COVERAGE_DIR)/tests.log)
	grep -Ev '$(SUMMARY_LINE)' $(COVERAGE_DIR)/tests.log || true
endif
	$(PYTHON) scripts/coverage.py report --out $(COVERAGE_DIR)/tests --log $(COVERAGE_DIR)/tests.log \
	  $(if $(TEST_ONLY),--only '$(TEST_ONLY)')

# The long error-rate comparison quoted in the README, outside CI
fer:
	$(PYTHON) -m dv.model.fer --frames 20000 --noise-frames 20000 --agreement --adaptive --configs 4:39,4:57,8:39,8:57 --jobs $(JOBS)

# The long PBCH soft-combining comparison, outside CI
COMBINE_FRAMES ?= 20000
COMBINE_BURSTS ?= 1,2,4
fer-combine:
	$(PYTHON) -m dv.model.fer --configs none --combine --bursts $(COMBINE_BURSTS) --frames $(COMBINE_FRAMES) --jobs $(JOBS)

# Frames found with every LLR at +-31 and a share of the signs wrong, outside CI
PINNED_FRAMES ?= 200
fer-pinned:
	$(PYTHON) -m dv.model.fer --configs none --pinned --frames $(PINNED_FRAMES) --jobs $(JOBS)

synth:
	mkdir -p $(SYNTH_DIR)
	SYNTH_TOP=$(TOP) SYNTH_FILES=rtl/$(TOP).f SYNTH_SDC=$(SYNTH_SDC) SYNTH_OUT=$(SYNTH_DIR) \
	SYNTH_LIBS="$(SYNTH_LIBS)" SYNTH_JOBS=$(JOBS) SYNTH_PARAMS="$(SYNTH_PARAMS)" SYNTH_EQUIV=$(SYNTH_EQUIV) SYNTH_KEEP="$(SYNTH_KEEP)" SYNTH_TREES="$(SYNTH_TREES)" \
	$(SYNTH) 2>&1 | tee $(SYNTH_DIR)/synth.log
	@cat $(SYNTH_DIR)/summary.txt

# Layout of each unit from its own synthesis, outside CI. PNR_PARAMS_<unit>
# gives a unit parameters for a reduced build.
PNR_UNITS ?= rsl_host rsl_result_writer rsl_slot_seq rsl_llr_gather rsl_rate_recover \
	rsl_code_construct rsl_metric_sort rsl_crc_et rsl_uci_enc rsl_path_mem rsl_sc_pe_group \
	rsl_sc_leaf rsl_sc_node rsl_sc_frame rsl_sc_engine
PNR_CORES ?= 4
# The engine is laid out with a list of four and codes up to N = 128, the
# smallest size at which every PE group also reads the path memory
PNR_PARAMS_rsl_sc_engine = LIST_SIZE=4 LOG_N_MAX=7
PNR_DIR = $(BUILD_DIR)/pnr
PNR_ROUTED = $(PNR_DIR)/results/asap7/$(1)/base/6_final.v
PNR_UNIT = echo "synthesis and layout of $(1)"; \
	rm -rf $(foreach stage,logs reports results objects,$(PNR_DIR)/$(stage)/asap7/$(1)); \
	{ $(MAKE) --no-print-directory synth TOP=$(1) JOBS=$(PNR_CORES) SYNTH_EQUIV=1 \
	    SYNTH_PARAMS="$(PNR_PARAMS_$(1))" > $(PNR_DIR)/$(1).synth.log 2>&1 && \
	  $(call PNR_FLOW,$(1),$(BUILD_DIR)/synth/$(1)/$(1).v,$(PNR_DIR)) > $(PNR_DIR)/$(1).log 2>&1; } || \
	echo "FAIL layout of $(1), log $(PNR_DIR)/$(1).log"

pnr:
	@mkdir -p $(PNR_DIR)
	@$(foreach unit,$(PNR_UNITS),$(call PNR_UNIT,$(unit));)
	$(PYTHON) scripts/pnr_report.py --work $(PNR_DIR) $(PNR_UNITS)

# Each routed netlist of make pnr against the RTL of its synthesis
EQUIV_DIR = $(BUILD_DIR)/equiv
EQUIV_UNIT = dir=$(EQUIV_DIR)/$(1); synth=$(BUILD_DIR)/synth/$(1); rm -rf $$dir; mkdir -p $$dir/in; \
	if cp $$synth/ref.v $$synth/ref.v.boxes $$dir/in/ && cp -r $$synth/stages $$dir/in/ && \
	  cp $(call PNR_ROUTED,$(1)) $$dir/in/net.v && $(call EQUIV_JOB,$(1),$$dir/job.yaml) && \
	  $(call EQUIV_RUN,$$dir); then echo "PASS equiv $(1)"; \
	else echo "FAIL equiv $(1), see $$dir"; status=1; fi

equiv:
	@status=0; $(foreach unit,$(PNR_UNITS),$(call EQUIV_UNIT,$(unit));) exit $$status

# One top-level test on the synthesized netlist of rsl_top, from unknown
# register values, with the reset check of dv/tb/tb_gls_reset.sv. The
# testbench's own list names the macro models.
GLS_TEST ?= top_dci_levels_uci
GLS_DIR = $(BUILD_DIR)/gls
GLS_NETLIST ?= $(BUILD_DIR)/synth/rsl_top/rsl_top.v
GLS_TIMEOUT ?= 36000

gls:
	@$(call REQUIRE,$(GLS_NETLIST))
	mkdir -p $(GLS_DIR)
	{ echo $(abspath $(GLS_NETLIST)); printf '%s\n' $(GLS_CELL_MODELS); \
	  grep -v '^-f' dv/tb/tb_top.f; echo dv/tb/tb_gls_reset.sv; } > $(GLS_DIR)/tb_top_gls.f
	awk '$$1 == "$(GLS_TEST)" { $$1 = "gls_" $$1; $$2 = "$(GLS_DIR)/tb_top_gls.f"; print }' \
	  dv/tests.list > $(GLS_DIR)/tests.list
	@test -s $(GLS_DIR)/tests.list || { echo "FAIL $(GLS_TEST) is not in dv/tests.list"; exit 1; }
	$(PYTHON) dv/run_tests.py --list $(GLS_DIR)/tests.list --known /dev/null --out $(GLS_DIR) \
	  --run '$(GLS_RUN)' --fail-pattern '$(SIM_FAIL_PATTERN)' --jobs 1 --timeout $(GLS_TIMEOUT)

# Each model and each variant it names must finish within five minutes, and each
# counterexample it names must fail with its own message
model:
	$(PYTHON) model/run_models.py --out $(BUILD_DIR)/murphi --timeout 300

# SymbiYosys proofs at reduced sizes, every task in parallel. FORMAL_ONLY
# runs only those proofs, e.g. make formal FORMAL_ONLY=crc_alive
FORMAL_PROOFS ?= sort seq path_mem node crc_alive
FORMAL_TIMEOUT ?= 1200
FORMAL_ONLY ?=
formal:
	$(PYTHON) formal/run_proofs.py --out $(BUILD_DIR)/formal --jobs $(JOBS) \
	  --timeout $(FORMAL_TIMEOUT) --expect '$(FORMAL_PROOFS)' $(if $(FORMAL_ONLY),--only '$(FORMAL_ONLY)')

polar-pkg:
	$(PYTHON) dv/model/gen_polar_pkg.py rtl/rsl_polar_pkg.sv

clean:
	rm -rf $(BUILD_DIR)
