SHELL := /bin/bash
.SHELLFLAGS := -o pipefail -c
.DEFAULT_GOAL := ci

BUILD := build
TOP := fz_top
BUILDS := fz fz_lean fz_ports1 fz_ports2 fz_ports4
PACKAGES := rtl/fz_pkg.sv $(filter-out rtl/fz_pkg.sv,$(sort $(wildcard rtl/*_pkg.sv)))

VERILATOR ?= verilator
SLANG ?= slang
VERIBLE_FORMAT ?= verible-verilog-format
PYTHON ?= python3
RUMUR ?= rumur
CC ?= gcc

include tools/tools.mk
include dv/tests.mk

# lint waivers, one reason each inside the files
VERILATOR_WAIVERS := rtl/lint_waivers.vlt
SLANG_WAIVERS := rtl/lint_waivers_slang.f
VERILATOR_LINT = $(VERILATOR) --lint-only -Wall $(VERILATOR_WAIVERS)
SLANG_LINT = $(SLANG) -q --error-limit 50 -f $(SLANG_WAIVERS)

# most cores that one build takes, and most builds at once (empty for no limit, which a host short of
# memory may set to 1); builds and runs share TEST_JOBS cores
VERILATOR_JOBS ?= $(shell nproc)
VERILATOR_BUILDS ?=

# a build's object files and generated C++ are deleted once its binary is linked, which keeps a shared
# build of the block at its binary instead of several hundred megabytes; set to 1 to keep them
VERILATOR_KEEP_OBJECTS ?=

# every build compiles the same runtime library, which a compiler cache in the build folder
# then compiles only once
OBJCACHE := $(if $(shell command -v ccache 2> /dev/null),ccache)
export CCACHE_DIR := $(CURDIR)/$(BUILD)/ccache

# C++ optimisation by the processor seconds of a build and its runs together: the shared builds of
# the block run the long top-level benches at -O1, and a build of one bench, whose runs are short,
# is compiled at -O0, which the testbench's inlined tasks make several times cheaper
VERILATOR_CFLAGS ?= -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1 OBJCACHE=$(OBJCACHE)"
VERILATOR_BENCH_CFLAGS ?= -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O1 OBJCACHE=$(OBJCACHE)"

# Verilator groups a model's C++ by the jobs of its build, and a bench built alone on six jobs took
# about twice the processor time of one built on one or two, so such a build keeps two groups
VERILATOR_BENCH_GROUPS ?= 2

# simulation: random initial state, assertions on
# the block's sequential logic is split into many functions, which the C++ compiler takes in parallel
# and far faster than one function of several megabytes
VERILATOR_BUILD = $(VERILATOR) --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
  --x-initial unique --x-assign unique --output-split-cfuncs 5000 $(1) $(VERILATOR_COVERAGE) \
  -f {flist} --top-module {top} -Mdir {dir}/obj
VERILATOR_RUN_ARGS = +seed={seed} +verilator+seed+{seed} +verilator+rand+reset+2 \
  +verilator+coverage+file+{out}/coverage_{seed}.dat
VERILATOR_SIM = verilator@@$(call VERILATOR_BUILD,$(VERILATOR_BENCH_CFLAGS)) -j {jobs} \
  --output-groups $(VERILATOR_BENCH_GROUPS)@@{dir}/obj/V{top} \
  $(VERILATOR_RUN_ARGS)@@

# the top-level tests share one build per block file list and parameter set
VERILATOR_SHARED = verilator@@$(call VERILATOR_BUILD,$(VERILATOR_CFLAGS)) -j {jobs}@@{dir}/obj/Vtb_shared \
  +test={top} $(VERILATOR_RUN_ARGS)

# line coverage of rtl/, which holds the branches of every if and case, and the testbench's covergroups
VERILATOR_COVERAGE ?= --coverage-line --coverage-user dv/coverage_scope.vlt

# ASAP7 slow corner, standard cells first since the first library sets the units
PLATFORM := $(FLOW_HOME)/platforms/asap7
LIB_DIR := $(PLATFORM)/lib/NLDM
STD_LIBS := $(addprefix $(LIB_DIR)/,asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz)
MACROS := fakeram7_64x256 fakeram7_128x64 fakeram_256x64 fakeram7_256x32 fakeram7_2048x39 \
  fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
MACRO_LIBS := $(foreach macro,$(MACROS),$(LIB_DIR)/$(macro).lib)
MACRO_STUBS := $(BUILD)/macros/fz_macros.sv

.PHONY: ci lint lint-unit test regress coverage coverage-full elab formal synth synth-units pnr pnr-synth pnr-layout pnr-equiv pnr-gates pnr-gates-routed model mutants mutants-ci pcap-check versions clean check-platform

CI_STEPS := lint test elab coverage formal mutants-ci

# every step runs even after a failure, and the test summary line comes last; each step's wall
# and processor seconds (its own and those of every process it waited for) go to ci-STEP.time
ci:
	@mkdir -p $(BUILD)
	@status=0; TIMEFORMAT='%R %U %S'; \
	for step in $(CI_STEPS); do \
	  if { time $(MAKE) --no-print-directory $$step 2>&1 | tee $(BUILD)/ci-$$step.log; } 2> $(BUILD)/ci-$$step.time; then \
	    result=passed; \
	  else \
	    result=FAILED; status=1; \
	  fi; \
	  echo "ci: $$step $$result, $$(awk '{printf "%.0f s of wall time, %.0f s of cpu", $$1, $$2 + $$3}' $(BUILD)/ci-$$step.time)"; \
	done; \
	cat $(foreach step,$(CI_STEPS),$(BUILD)/ci-$(step).time) | \
	  awk '{wall += $$1; cpu += $$2 + $$3} END {printf "ci: %.0f s of wall time, %.0f s of cpu\n", wall, cpu}'; \
	grep -E '^[0-9]+ passed, [0-9]+ failed$$' $(BUILD)/ci-test.log | tail -n 1 | grep . || echo "0 passed, 1 failed"; \
	exit $$status

# the checks run side by side, the Verilator lint of the default build first since it takes longest;
# each check's output is printed whole when it ends
LINT_JOBS ?= $(shell nproc)
LINT_VERILATOR := $(addprefix lint-verilator-,$(BUILDS))
LINT_SLANG := $(addprefix lint-slang-,$(BUILDS))
LINT_CHECKS := $(LINT_VERILATOR) $(LINT_SLANG) lint-format

lint:
	@$(MAKE) --no-print-directory --keep-going --output-sync=target -j $(LINT_JOBS) $(LINT_CHECKS); \
	status=$$?; \
	if [ $$status = 0 ]; then echo "lint passed"; else echo "lint FAILED"; fi; \
	exit $$status

.PHONY: $(LINT_CHECKS)

$(LINT_VERILATOR): lint-verilator-%:
	@echo "lint: verilator $*"; \
	$(VERILATOR_LINT) -f rtl/$*.f --top-module $(TOP)

$(LINT_SLANG): lint-slang-%:
	@echo "lint: slang $*"; \
	$(SLANG_LINT) -f rtl/$*.f --top $(TOP)

lint-format:
	@echo "lint: format"; \
	status=0; \
	if command -v $(VERIBLE_FORMAT) > /dev/null; then \
	  for file in rtl/*.sv; do \
	    $(VERIBLE_FORMAT) --verify $$file > /dev/null 2>&1 || { echo "lint: $$file is not formatted"; status=1; }; \
	  done; \
	else \
	  echo "lint: $(VERIBLE_FORMAT) not found"; status=1; \
	fi; \
	exit $$status

# the packages that the unit's files name, fz_pkg first
UNIT_PACKAGES = rtl/fz_pkg.sv $(filter-out rtl/fz_pkg.sv,$(addprefix rtl/,$(addsuffix .sv, \
  $(shell grep -ohE '\bfz_[a-z0-9_]*_pkg\b' rtl/$(UNIT)*.sv 2>/dev/null | sort -u))))

lint-unit:
	@test -n "$(UNIT)" || (echo "usage: make lint-unit UNIT=fz_name"; false)
	$(VERILATOR_LINT) $(UNIT_PACKAGES) -y rtl +libext+.sv --top-module $(UNIT) rtl/$(UNIT).sv
	$(SLANG_LINT) $(UNIT_PACKAGES) -y rtl --libext .sv --top $(UNIT) rtl/$(UNIT).sv

test:
	@$(PYTHON) scripts/run_tests.py --build $(BUILD)/test --seeds "$(SEEDS)" --tests "$(TESTS)" \
	  --sims "$(SIMS)" --ci-sims verilator --jobs $(TEST_JOBS) --build-jobs $(VERILATOR_JOBS) $(if $(VERILATOR_BUILDS),--builds $(VERILATOR_BUILDS)) \
	  $(if $(VERILATOR_KEEP_OBJECTS),--keep-objects) --timeout $(TEST_TIMEOUT) --known $(KNOWN_ISSUES) \
	  --build-timeout $(BUILD_TIMEOUT) $(if $(ALL_SIMS),--all-sims) $(if $(LONG),--long) $(if $(FULL),--full) \
	  $(if $(SHORTENED),--shortened) $(if $(PLAN),--plan) --sim '$(VERILATOR_SIM)' --sim '$(SIMULATOR_RUN)' --shared '$(VERILATOR_SHARED)'

# every bench with its whole stimulus on its own block in both simulators, the long ones too, where
# make test runs a bench in the simulator only when its file list has a line '// ci sims:' that names it.
# Every run has passed within 1,200 s or has a limit of its own of at least three times its time,
# so the least limit of 3,600 s keeps three times the time of every run.
REGRESS_TIMEOUT := 3600

# tb_pps_loop runs 625 million cycles in Verilator, which a build with coverage at -O0 would take
# more than ten hours over. It is built as make pps-servo builds it, in a folder of its own, and
# runs on one of the TEST_JOBS cores beside the other benches.
REGRESS_OPTIMISED := tb_pps_loop
REGRESS_BENCHES = $(filter-out $(REGRESS_OPTIMISED),$(basename $(notdir $(wildcard dv/unit/*/tb_*.f dv/top/*.f))))

regress:
	@mkdir -p $(BUILD)/regress; \
	$(MAKE) --no-print-directory test BUILD=$(BUILD)/regress/optimised FULL=1 LONG=1 ALL_SIMS=1 SIMS= \
	  TESTS="$(REGRESS_OPTIMISED)" TEST_JOBS=1 TEST_TIMEOUT=$(REGRESS_TIMEOUT) $(VERILATOR_OPTIMISED) \
	  > $(BUILD)/regress/optimised.log 2>&1 & optimised=$$!; \
	status=0; \
	$(MAKE) --no-print-directory test BUILD=$(BUILD)/regress FULL=1 LONG=1 ALL_SIMS=1 SIMS= \
	  TESTS="$(REGRESS_BENCHES)" TEST_JOBS=$$(( $(TEST_JOBS) > 1 ? $(TEST_JOBS) - 1 : 1 )) \
	  TEST_TIMEOUT=$(REGRESS_TIMEOUT) || status=1; \
	wait $$optimised || status=1; \
	cat $(BUILD)/regress/optimised.log; \
	exit $$status

# judges the coverage files of the Verilator runs that make test left, and runs nothing itself
COVERAGE_LINE_TARGET := 90
COVERAGE_BRANCH_TARGET := 90
COVERAGE_EXCLUSIONS := dv/coverage_exclusions.tsv

coverage:
	@$(PYTHON) scripts/coverage.py $(BUILD)/test/verilator --out $(BUILD)/coverage/summary.txt \
	  --exclusions $(COVERAGE_EXCLUSIONS) --known $(KNOWN_ISSUES) --testbench dv \
	  --line-target $(COVERAGE_LINE_TARGET) --branch-target $(COVERAGE_BRANCH_TARGET)

# the Verilator runs that make test shortens, run in full, and the points of rtl/ and cover points that
# only one of the two sets hits, each merged with the other runs of make test (which must have run)
coverage-full:
	@$(MAKE) --no-print-directory test BUILD=$(BUILD)/full FULL=1 SHORTENED=1 SIMS=verilator TESTS=; \
	status=$$?; \
	$(PYTHON) scripts/coverage.py $(BUILD)/test/verilator --full $(BUILD)/full/test/verilator \
	  --out $(BUILD)/full/compare.txt --exclusions $(COVERAGE_EXCLUSIONS) --known $(KNOWN_ISSUES) \
	  --line-target $(COVERAGE_LINE_TARGET) --branch-target $(COVERAGE_BRANCH_TARGET) || status=1; \
	exit $$status

# every proof in dv/formal, FORMAL_ONLY="names or globs" for a few
FORMAL_JOBS ?= $(shell nproc)
FORMAL_TIMEOUT ?= 300

formal:
	@$(PYTHON) scripts/formal.py --dir dv/formal --build $(BUILD)/formal --jobs $(FORMAL_JOBS) \
	  --timeout $(FORMAL_TIMEOUT) $(if $(FORMAL_ONLY),--only "$(FORMAL_ONLY)")

check-platform:
	@test -n "$(FLOW_HOME)" && test -d $(LIB_DIR) || (echo "FLOW_HOME does not hold the asap7 platform"; false)

$(MACRO_STUBS): scripts/macro_stubs.py | check-platform
	@mkdir -p $(dir $@)
	$(PYTHON) scripts/macro_stubs.py $@ $(MACRO_LIBS)

elab: $(MACRO_STUBS)
	@status=0; \
	for build in $(BUILDS); do \
	  echo "elab: $$build"; \
	  $(SYNTH_LINT) --top $(TOP) -f rtl/$$build.f || status=1; \
	done; \
	if [ $$status = 0 ]; then echo "elab passed"; else echo "elab FAILED"; fi; \
	exit $$status

synth: check-platform
	@mkdir -p $(BUILD)/synth
	TMPDIR=/tmp $(SYNTH_RUN) $(TOP) rtl/fz.f syn/fz_top.sdc $(BUILD)/synth/$(TOP).v \
	  $(STD_LIBS) $(MACRO_LIBS) > $(BUILD)/synth/synth.log 2>&1 || (tail -30 $(BUILD)/synth/synth.log; false)
	awk '/^==== /{part=$$2; next} part=="results"' $(BUILD)/synth/synth.log > $(BUILD)/synth/results.txt
	awk '/^==== /{part=$$2; next} part=="cells"' $(BUILD)/synth/synth.log > $(BUILD)/synth/cells.txt
	awk '/^==== /{part=$$2; next} part=="paths"' $(BUILD)/synth/synth.log > $(BUILD)/synth/paths.txt
	awk '/^==== /{part=$$2; next} part=="failing"' $(BUILD)/synth/synth.log > $(BUILD)/synth/failing.txt
	@cat $(BUILD)/synth/results.txt
	@echo "failing endpoints: $$(grep -v "$(SYNTH_NONE_FAILING)" $(BUILD)/synth/failing.txt | grep -c .) (list in $(BUILD)/synth/failing.txt)"

# each unit alone with the same script, constraints and libraries, then one table of them all
SYNTH_UNIT_LIST := syn/units.tsv
SYNTH_UNITS := $(shell grep -v '^\#' $(SYNTH_UNIT_LIST) | cut -f1)
SYNTH_UNIT_DIR := $(BUILD)/synth-units
SYNTH_UNIT_PACKAGES := $(shell grep -E '^rtl/.*_pkg\.sv' rtl/fz.f)

synth-units: check-platform
	@mkdir -p $(SYNTH_UNIT_DIR); status=0; \
	for unit in $(SYNTH_UNITS); do \
	  dir=$(SYNTH_UNIT_DIR)/$$unit; mkdir -p $$dir; \
	  { echo "-y rtl"; echo "+libext+.sv"; printf '%s\n' $(SYNTH_UNIT_PACKAGES) rtl/$$unit.sv; } > $$dir/files.f; \
	  echo "synth-units: $$unit"; \
	  TMPDIR=/tmp $(SYNTH_RUN) $$unit $$dir/files.f syn/fz_top.sdc $$dir/$$unit.v \
	    $(STD_LIBS) $(MACRO_LIBS) > $$dir/synth.log 2>&1 || \
	    { echo "synth-units: $$unit FAILED"; tail -5 $$dir/synth.log; status=1; }; \
	done; \
	$(SYNTH_TABLE) --units $(SYNTH_UNIT_LIST) --logs $(SYNTH_UNIT_DIR) --out $(SYNTH_UNIT_DIR)/units.md || status=1; \
	exit $$status

# layout of the whole block: synthesis with the units of syn/units.tsv kept as modules, the stock
# flow at both ASAP7 corners, then equivalence of the routed netlist with the source, whole, by unit or
# through the synthesized netlist;
# PNR_BUILD=fz_ports4 lays out another build of rtl/
PNR_BUILD ?= fz
PNR_DIR = $(BUILD)/pnr/$(PNR_BUILD)
PNR_CORES ?= 4
PNR_RESULTS = $(PNR_DIR)/flow/results/asap7/$(TOP)/base
PNR_REPORTS = $(PNR_DIR)/flow/reports/asap7/$(TOP)/base

# peak memory and processor time of each long step, where GNU time is installed
MEASURE = $(if $(wildcard /usr/bin/time),/usr/bin/time -v -o $(1) env)

# units synthesized alone and placed verbatim into the block netlist, so that each can be proved
# against its source with stages of its own size
PNR_ALONE_UNITS ?= fz_ts_store
PNR_KEPT_UNITS = $(filter-out $(PNR_ALONE_UNITS),$(SYNTH_UNITS))

# the block is synthesized first with these units as boxes, so that each alone run takes exactly
# the parameters that the block's elaboration gives its instances
pnr-synth: check-platform
	@dir=$(PNR_DIR)/synth; rm -rf $$dir; mkdir -p $$dir/stages; \
	echo "pnr: $(PNR_BUILD) synthesis$(if $(PNR_ALONE_UNITS), with $(PNR_ALONE_UNITS) as boxes)"; \
	TMPDIR=/tmp SYNTH_STAGES=$$dir/stages SYNTH_KEEP_MODULES="$(PNR_KEPT_UNITS)" SYNTH_BLACKBOXES="$(PNR_ALONE_UNITS)" \
	  $(call MEASURE,$$dir/synth.time) $(SYNTH_RUN) $(TOP) rtl/$(PNR_BUILD).f syn/fz_top.sdc \
	  $$dir/$(TOP).boxes.v $(STD_LIBS) $(MACRO_LIBS) > $$dir/synth.log 2>&1 || \
	  { echo "pnr: $(PNR_BUILD) synthesis FAILED"; tail -5 $$dir/synth.log; exit 1; }; \
	units=""; \
	for unit in $(PNR_ALONE_UNITS); do \
	  unit_dir=$$dir/$$unit; mkdir -p $$unit_dir/stages; \
	  { echo "-y rtl"; echo "+libext+.sv"; printf '%s\n' $(SYNTH_UNIT_PACKAGES) rtl/$$unit.sv; \
	    $(PYTHON) scripts/fixed_modules.py parameters $$dir/$(TOP).boxes.v $$unit; } > $$unit_dir/files.f || \
	    { echo "pnr: no parameters of $$unit"; exit 1; }; \
	  echo "pnr: $$unit alone, $$(grep -c '^-G' $$unit_dir/files.f) parameters from the block"; \
	  TMPDIR=/tmp SYNTH_STAGES=$$unit_dir/stages $(call MEASURE,$$unit_dir/synth.time) $(SYNTH_RUN) $$unit \
	    $$unit_dir/files.f syn/fz_top.sdc $$unit_dir/$$unit.v $(STD_LIBS) $(MACRO_LIBS) > $$unit_dir/synth.log 2>&1 || \
	    { echo "pnr: $$unit synthesis FAILED"; tail -5 $$unit_dir/synth.log; exit 1; }; \
	  units="$$units --unit $$unit:$$unit_dir/$$unit.v:$$unit_dir/files.f"; \
	done; \
	$(PYTHON) scripts/fixed_modules.py splice $$dir/$(TOP).boxes.v $$units -o $$dir/$(TOP).v

pnr-layout: check-platform
	@dir=$(CURDIR)/$(PNR_DIR); rm -rf $$dir/flow; mkdir -p $$dir/flow; \
	echo "pnr: $(PNR_BUILD) layout"; \
	MAKEFLAGS= TMPDIR=/tmp $(call MEASURE,$$dir/flow.time) make -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(CURDIR)/syn/config.mk DESIGN_NAME=$(TOP) SYNTH_NETLIST_FILES=$$dir/synth/$(TOP).v \
	  WORK_HOME=$$dir/flow NUM_CORES=$(PNR_CORES) $(LAYOUT_FLOW_TOOLS) finish > $$dir/flow.log 2>&1 || \
	  { echo "pnr: $(PNR_BUILD) layout FAILED"; tail -20 $$dir/flow.log; false; }

# the routed netlist against the source, whole and flat; where that gives no verdict the top with
# the units as boxes, then each unit; where those give none either, the routed netlist against the
# synthesized one and that against the source by unit. PNR_EQUIV_ONLY="checks" reruns a few
# checks, and each check stops undecided after PNR_EQUIV_WALL seconds (the flat one after
# PNR_EQUIV_WHOLE_WALL) or, where PNR_EQUIV_MEMORY is given, past that many GB
PNR_NETLIST ?= $(PNR_RESULTS)/6_final.v
PNR_EQUIV_DIR ?= $(PNR_DIR)/equiv
PNR_EQUIV_WALL ?= 3600
PNR_EQUIV_WHOLE_WALL ?= $(PNR_EQUIV_WALL)

pnr-equiv: check-platform
	@echo "pnr: $(PNR_BUILD) equivalence"; mkdir -p $(PNR_EQUIV_DIR); \
	$(EQUIV_RUN) --top $(TOP) --files rtl/$(PNR_BUILD).f --stages $(PNR_DIR)/synth/stages \
	  $(if $(PNR_ALONE_UNITS),--unit-stages $(foreach unit,$(PNR_ALONE_UNITS),$(unit)=$(PNR_DIR)/synth/$(unit)/stages)) \
	  --netlist $(PNR_NETLIST) --synthesized $(PNR_DIR)/synth/$(TOP).v --work $(PNR_EQUIV_DIR) \
	  --units $(SYNTH_UNITS) --threads $(PNR_CORES) --wall $(PNR_EQUIV_WALL) --whole-wall $(PNR_EQUIV_WHOLE_WALL) \
	  $(if $(PNR_EQUIV_MEMORY),--memory $(PNR_EQUIV_MEMORY)) $(if $(PNR_EQUIV_ONLY),--only $(PNR_EQUIV_ONLY)) \
	  --libs $(STD_LIBS) $(MACRO_LIBS) \
	  > $(PNR_EQUIV_DIR).log 2>&1 || { echo "pnr: $(PNR_BUILD) equivalence FAILED"; grep '^equiv: .* (exit' $(PNR_EQUIV_DIR).log; false; }

# gate-level runs of the one-port block, with the RAM wrappers' behavioural model in place of their
# macros and the time unit and servo kept whole for the testbench's probes
GATE_DIR := $(BUILD)/pnr/gates
GATE_CELLS := $(sort $(wildcard $(PLATFORM)/verilog/stdcell/asap7sc7p5t_*_RVT_*.v)) \
  $(PLATFORM)/verilog/stdcell/empty.v
GATE_TB_FILES := $(filter-out -f rtl/fz_ports1.f,$(shell sed -e 's|//.*||' dv/top/tb_ports1_e2e.f))
# the testbench's short post-reset drain window, which the netlist must be built with
GATE_DRAIN := $(shell sed -n 's/.*SHORT_RESET_DRAIN = \([0-9]*\);.*/\1/p' dv/top/fz_top_env_pkg.sv)
GATE_PARAMETERS := parameter int NUM_PORTS = 1, parameter int TS_DEPTH = 64, parameter bit USE_TC = 1, \
  parameter bit USE_P2P = 1, parameter bit USE_IPV6 = 1, parameter int unsigned RESET_DRAIN_CYCLES = $(GATE_DRAIN)
# tb_e2e runs whole at gate level; GATE_E2E_ARGS=+tag_rotation runs one tag count per encapsulation
# and step mode, a third of the cycles
GATE_E2E_ARGS ?=
# The netlist starts tb_e2e from unknown state, as it does tb_gate_reset, because the random start
# runs the netlist at less than an eighth of the pace. GATE_E2E_RANDOM=1 gives it the random start.
GATE_E2E_RANDOM ?=

pnr-gates: check-platform
	@test -n "$(GATE_DRAIN)" || { echo "pnr: no SHORT_RESET_DRAIN in dv/top/fz_top_env_pkg.sv"; false; }
	@mkdir -p $(GATE_DIR); echo "pnr: one-port block synthesis for the gate-level runs"; \
	printf '%s\n' "-f rtl/fz_ports1.f" "-GRESET_DRAIN_CYCLES=$(GATE_DRAIN)" > $(GATE_DIR)/synth.f; \
	TMPDIR=/tmp SYNTH_BLACKBOXES="fz_ram_1p fz_ram_1r1w" SYNTH_KEEP_MODULES="fz_phc fz_servo" \
	  $(call MEASURE,$(GATE_DIR)/synth.time) $(SYNTH_RUN) $(TOP) $(GATE_DIR)/synth.f syn/fz_top.sdc $(GATE_DIR)/netlist.v $(STD_LIBS) \
	  > $(GATE_DIR)/synth.log 2>&1 || { echo "pnr: gate-level synthesis FAILED"; tail -5 $(GATE_DIR)/synth.log; false; }
	@sed -E '0,/^module $(TOP) ?\(/s//module $(TOP) #($(GATE_PARAMETERS)) (/' $(GATE_DIR)/netlist.v \
	  > $(GATE_DIR)/netlist_tb.v
	@printf '%s\n' $(SYNTH_UNIT_PACKAGES) rtl/fz_ram_1p.sv rtl/fz_ram_1r1w.sv $(GATE_CELLS) > $(GATE_DIR)/design.f
	@{ cat $(GATE_DIR)/design.f; echo $(GATE_DIR)/netlist.v; echo dv/gate/tb_gate_reset.sv; } > $(GATE_DIR)/reset.f
	@{ cat $(GATE_DIR)/design.f; echo $(GATE_DIR)/netlist_tb.v; echo -GNUM_PORTS=1; \
	  printf '%s\n' $(GATE_TB_FILES); } > $(GATE_DIR)/e2e.f
	@status=0; \
	echo "pnr: gate-level reset from unknown state"; \
	$(call MEASURE,$(GATE_DIR)/reset.time) $(GATE_SIM) -f $(GATE_DIR)/reset.f --top tb_gate_reset \
	  > $(GATE_DIR)/reset.log 2>&1 || status=1; \
	grep -E '^tb_gate_reset:|[Ee]rror' $(GATE_DIR)/reset.log | head -20; \
	echo "pnr: gate-level tb_e2e, one port $(GATE_E2E_ARGS)"; \
	$(call MEASURE,$(GATE_DIR)/e2e.time) $(GATE_SIM) -f $(GATE_DIR)/e2e.f --top tb_e2e +seed=1 \
	  +outdir=$(GATE_DIR)/e2e $(GATE_E2E_ARGS) $(if $(GATE_E2E_RANDOM),$(GATE_SIM_RANDOM)) \
	  > $(GATE_DIR)/e2e.log 2>&1 || status=1; \
	tail -5 $(GATE_DIR)/e2e.log; \
	if [ $$status = 0 ]; then echo "pnr: gate-level runs passed"; else echo "pnr: gate-level runs FAILED"; fi; \
	exit $$status

# the same two runs on the routed netlist of the laid-out block, with the memory macros as the RAM
# wrappers' models; the netlist keeps the block's own post-reset drain window, which tb_e2e then
# waits out, so its run stops after GATE_ROUTED_TIMEOUT seconds and prints its cycle count as it
# goes; tb_e2e starts from unknown state as in pnr-gates unless GATE_E2E_RANDOM=1
GATE_ROUTED_DIR = $(PNR_DIR)/gates
GATE_ROUTED_PORTS = $(or $(patsubst fz_ports%,%,$(filter fz_ports%,$(PNR_BUILD))),8)
GATE_ROUTED_TIMEOUT ?= 3600
GATE_ROUTED_PARAMETERS = parameter int NUM_PORTS = $(GATE_ROUTED_PORTS), parameter int TS_DEPTH = 64, \
  parameter bit USE_TC = 1, parameter bit USE_P2P = 1, parameter bit USE_IPV6 = 1

pnr-gates-routed: check-platform
	@test -f $(PNR_NETLIST) || { echo "pnr: no routed netlist $(PNR_NETLIST)"; false; }
	@mkdir -p $(GATE_ROUTED_DIR)
	@sed -E '0,/^module $(TOP) ?\(/s//module $(TOP) #($(GATE_ROUTED_PARAMETERS)) (/' $(PNR_NETLIST) \
	  > $(GATE_ROUTED_DIR)/netlist_tb.v
	@printf '%s\n' $(SYNTH_UNIT_PACKAGES) rtl/fz_ram_1p.sv rtl/fz_ram_1r1w.sv dv/gate/fz_gate_macros.sv \
	  $(GATE_CELLS) > $(GATE_ROUTED_DIR)/design.f
	@{ cat $(GATE_ROUTED_DIR)/design.f; echo $(PNR_NETLIST); echo -GNUM_PORTS=$(GATE_ROUTED_PORTS); \
	  echo dv/gate/tb_gate_reset.sv; } > $(GATE_ROUTED_DIR)/reset.f
	@{ cat $(GATE_ROUTED_DIR)/design.f; echo $(GATE_ROUTED_DIR)/netlist_tb.v; echo +define+FZ_DEFAULT_DRAIN; \
	  echo -GNUM_PORTS=$(GATE_ROUTED_PORTS); printf '%s\n' $(GATE_TB_FILES); \
	  echo dv/gate/fz_gate_progress.sv; } > $(GATE_ROUTED_DIR)/e2e.f
	@status=0; \
	echo "pnr: gate-level reset from unknown state, routed $(PNR_BUILD)"; \
	$(call MEASURE,$(GATE_ROUTED_DIR)/reset.time) $(GATE_SIM) -f $(GATE_ROUTED_DIR)/reset.f --top tb_gate_reset \
	  > $(GATE_ROUTED_DIR)/reset.log 2>&1 || status=1; \
	grep -E '^tb_gate_reset:|[Ee]rror' $(GATE_ROUTED_DIR)/reset.log | head -20; \
	echo "pnr: gate-level tb_e2e, routed $(PNR_BUILD), from $(if $(GATE_E2E_RANDOM),a random,unknown) state"; \
	e2e_status=0; \
	$(call MEASURE,$(GATE_ROUTED_DIR)/e2e.time) timeout $(GATE_ROUTED_TIMEOUT) $(GATE_SIM) -f $(GATE_ROUTED_DIR)/e2e.f \
	  --top tb_e2e +seed=1 +outdir=$(GATE_ROUTED_DIR)/e2e $(if $(GATE_E2E_RANDOM),$(GATE_SIM_RANDOM)) \
	  > $(GATE_ROUTED_DIR)/e2e.log 2>&1 || e2e_status=$$?; \
	tail -5 $(GATE_ROUTED_DIR)/e2e.log; \
	if [ $$e2e_status = 124 ]; then echo "pnr: tb_e2e stopped at the time limit of $(GATE_ROUTED_TIMEOUT) s"; fi; \
	if [ $$e2e_status != 0 ]; then status=1; fi; \
	if [ $$status = 0 ]; then echo "pnr: routed gate-level runs passed"; else echo "pnr: routed gate-level runs FAILED"; fi; \
	exit $$status

# every step runs even after a failure, and the table reads whatever reports exist. The routed
# netlist's gate-level runs (pnr-gates-routed) stay outside, since tb_e2e cannot end within the
# target's hour on a routed netlist (README, Known issues).
pnr: check-platform
	@status=0; \
	$(MAKE) --no-print-directory pnr-synth && \
	$(MAKE) --no-print-directory pnr-layout && \
	$(MAKE) --no-print-directory pnr-equiv || status=1; \
	$(PYTHON) scripts/pnr_report.py --reports $(PNR_REPORTS) --equivalence $(PNR_EQUIV_DIR) \
	  --units $(SYNTH_UNIT_LIST) | tee $(PNR_DIR)/summary.txt || status=1; \
	$(MAKE) --no-print-directory pnr-gates || status=1; \
	if [ $$status = 0 ]; then echo "pnr passed"; else echo "pnr FAILED"; fi; \
	exit $$status

model:
	@models="$(wildcard dv/model/murphi/*.m)"; \
	test -n "$$models" || (echo "no models in dv/model/murphi"; false); \
	mkdir -p $(BUILD)/model; status=0; \
	for model in $$models; do \
	  name=$$(basename $$model .m); \
	  echo "model: $$name"; \
	  $(RUMUR) --output $(BUILD)/model/$$name.c $$model && \
	  $(CC) -std=c11 -O2 -mcx16 -o $(BUILD)/model/$$name $(BUILD)/model/$$name.c -lpthread && \
	  timeout 600 $(BUILD)/model/$$name > $(BUILD)/model/$$name.log 2>&1; rc=$$?; \
	  tail -5 $(BUILD)/model/$$name.log; \
	  [ $$rc = 0 ] || { echo "model $$name FAILED"; status=1; }; \
	done; exit $$status

mutants:
	@$(PYTHON) scripts/mutants.py run --table $(MUTANT_TABLE) --build $(BUILD)/mutants \
	  --timeout $(MUTANT_TIMEOUT) $(if $(MUTANT_UNIT),--unit $(MUTANT_UNIT)) --sim '$(SIMULATOR_RUN)' \
	  --stop='$(SIMULATOR_STOP)' --jobs $(TEST_JOBS) --reuse $(BUILD)/test

# the rows of the units that CI judges
mutants-ci:
	@$(MAKE) --no-print-directory mutants MUTANT_UNIT=$(CI_MUTANT_UNITS)

# decode captures with the script the tests use: make pcap-check PCAPS="a.pcap b.pcap" [PCAP_FLAGS=--no-fcs]
# (a .pcap.bad list beside a file leaves its frames out)
pcap-check:
	@test -n "$(PCAPS)" || (echo "usage: make pcap-check PCAPS=files"; false)
	$(PYTHON) scripts/check_pcap.py --nonempty $(PCAP_FLAGS) $(PCAPS)

versions:
	@$(VERILATOR) --version; $(SLANG) --version; $(VERIBLE_FORMAT) --version | head -2 | paste -sd ' '; $(TOOL_VERSIONS); $(RUMUR) --version; tshark --version | head -1

clean:
	rm -rf $(BUILD)
