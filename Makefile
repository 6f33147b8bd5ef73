# Eaves-RS build, lint and test entry points

BUILD ?= build
PYTHON ?= python3
VERILATOR ?= verilator
JOBS ?= $(shell nproc)

# Simulation builds: assertions on, random initial state, no host tuning. The code that
# runs every cycle is compiled at -O1 and the construction and initial code at -O0, which
# halves the compile of a large model. The RECOVER performance build compiles its fast
# code at -O2 instead (SIM_OPT_FAST), which runs that model about 1.75 times as fast.
VERILATOR_SIM = $(VERILATOR) --binary --timing --assert -O2 -j $(JOBS) $(SIM_GROUPS) \
	--x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style \
	-MAKEFLAGS OPT_FAST=$(SIM_OPT_FAST) -MAKEFLAGS OPT_GLOBAL=-O1 -MAKEFLAGS OPT_SLOW=-O0 \
	$(COV_BUILD_FLAGS)
SIM_OPT_FAST = -O1
# Verilator concatenates the generated files of a model into one per compile job. A unit
# model compiles every file on its own instead, so that a mutant copy recompiles only the
# files its fault changes. The engine builds keep the grouping, because each of their
# files reads the large header of the whole design and ungrouped they take far more CPU.
SIM_GROUPS = --output-groups 0
SIM_RUN_FLAGS = +verilator+rand+reset+2 +verilator+seed+1 $(COV_RUN_FLAGS)

# Verilator's C++ compiles go through ccache when it is installed. The runtime library is
# then compiled once for all models, and a model rebuilt with a one-line change (a mutant
# copy) only compiles the files that differ.
ifeq ($(origin OBJCACHE),undefined)
OBJCACHE := $(if $(shell command -v ccache),ccache)
endif
export OBJCACHE
# The cache lives in the build folder, so a machine without a home folder works too
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache

TEST_TARGETS :=
LINT_TARGETS :=
ELAB_TARGETS :=

.PHONY: all test lint elab ci clean
all: lint test elab

include $(sort $(wildcard dv/*.mk dv/*/*.mk dv/*/*/*.mk)) syn/syn.mk syn/synth.mk

test: $(TEST_TARGETS)
	@echo "make test: $(words $(TEST_TARGETS)) test groups passed"

lint: $(LINT_TARGETS)

elab: $(ELAB_TARGETS)

# Everything CI runs, in one make so that the short targets fill the cores beside the
# long ones. Make starts a target whose prerequisites were still being made only after it
# has started every other job it can, so the list below is the order of each round: the
# builds, then the tests, then the mutant rows. The long chains go first: the proofs, the
# RECOVER performance build and run, the shared engine build, the mutant rows that run
# longest (31, 32, 36, 37, 59 to 61 and 64 convert the whole engine again, and 57 and 42
# run the whole kes unit test before its watchdog fires) and the top-level tests of 150
# CPU seconds or more.
CI_FIRST_MUTANTS = $(filter $(MUTANT_RUNS),$(addprefix mutant-,31 36 32 37 59 60 61 64 57 42))
CI_LONG_TESTS = $(addprefix tb-test-,repair_random stop_states_repair verify_random \
	recover_refill stop_states_recover verify_bound host_write_out stop_states_repair_solve \
	encode_perf stop_states_verify repair_beyond host_write_bursts recover_masked \
	stop_states_encode)
ci: formal-ci tb-test-recover_perf $(TB_DIR)/top/tb_top $(CI_FIRST_MUTANTS) mutants \
	$(CI_LONG_TESTS) tb-test sweep-ci lint test elab coverage

# Under .ci/run every recipe line of make ci runs through .ci/timed, which prints the
# start, end and CPU time of each line that takes two minutes or more. The mutant copies
# have a path of their own, so their makes keep the plain shell.
ifeq ($(CI_TIMED),$(abspath .ci/timed))
SHELL := $(CI_TIMED)
.SHELLFLAGS := --target=$$@ -c
endif

clean:
	rm -rf $(BUILD)
