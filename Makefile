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
# long ones. The threaded engine build of the RECOVER target run starts first, then the
# shared engine build and the sweep builds. Make starts a target whose prerequisite was
# still building only after it has started every other job it can, so the RECOVER run
# still waits for the unit builds and lints to have started.
ci: tb-test-recover_perf tb-test sweep-ci mutants lint test elab formal-ci coverage

clean:
	rm -rf $(BUILD)
