# benches are found by name: dv/unit/<unit>/tb_<name>.f and dv/top/<name>.f
SEEDS ?= 1
TESTS ?=
SIMS ?=
TEST_JOBS ?= $(shell nproc)
# wall-clock limit of a run whose file list sets none, and the least limit of every run; the cycle
# watchdog of each testbench is the guard against a hang
TEST_TIMEOUT ?= 600
KNOWN_ISSUES := dv/known_issues.txt
MUTANT_TIMEOUT ?= 300
MUTANT_TABLE ?= dv/mutants/mutants.tsv
MUTANT_UNIT ?=
# units whose mutant rows CI runs: every row killed by a test that passes, or waived
CI_MUTANT_UNITS ?= fz_phc,fz_fifo,fz_edit,fz_ts_store,fz_msg_gen,fz_msg_rx,fz_tx_shim,fz_regs,fz_pps,fz_xchg,fz_p2p,fz_servo
# the shared build of the default block ran past 2,700 s of wall time on two jobs on a loaded host
BUILD_TIMEOUT ?= 10800
ALL_SIMS ?=
LONG ?=
# FULL=1 runs every bench with its whole stimulus on its own block, also where its file list shortens
# a run in one simulator; SHORTENED=1 picks the benches that such a line shortens
FULL ?=
SHORTENED ?=

# the servo target alone, 6.7 million cycles
.PHONY: servo-target
servo-target:
	$(MAKE) test TESTS=tb_servo_target SIMS=simulator

# Verilator build of one bench at full optimisation without coverage, for a bench of hundreds of
# millions of cycles
VERILATOR_OPTIMISED = VERILATOR_COVERAGE= \
  VERILATOR_BENCH_CFLAGS='-O3 -MAKEFLAGS "OPT_FAST=-O3 OPT_SLOW=-O1 OPT_GLOBAL=-O2 OBJCACHE=$(OBJCACHE)"'

# the 1PPS loop of the time unit, the 1PPS unit and the servo over four simulated seconds in the
# simulator and three in Verilator
.PHONY: pps-servo
pps-servo:
	$(MAKE) test TESTS=tb_pps_loop ALL_SIMS=1 TEST_TIMEOUT=5400 $(VERILATOR_OPTIMISED)

# the 1PPS loop in the servo model alone, 4,000 s at each oscillator error and initial phase, the last
# 2,000 s judged against the Servo chapter's bound
.PHONY: pps-servo-model
pps-servo-model:
	$(PYTHON) dv/model/servo_model.py pps-loop
