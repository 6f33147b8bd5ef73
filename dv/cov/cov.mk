# Line, branch and cover-point coverage of the simulations that make test runs

COV_DIR = $(BUILD)/cov
COV_RUN_DIR = $(abspath $(COV_DIR))/runs
# Every simulation build is instrumented, and every run writes its own data file. The
# name is made by the shell at run time, because several recipes run more than one test
# in a loop and make cannot tell those runs apart.
COV_BUILD_FLAGS = --coverage-line --coverage-user $(abspath dv/cov/cov.vlt)
COV_RUN_FLAGS = +verilator+coverage+file+`mkdir -p $(COV_RUN_DIR) && mktemp $(COV_RUN_DIR)/run.XXXXXXXX.dat`
COV_EXCLUDE = dv/cov/exclusions.txt
# Cover points of the verification plan, bound into tb_top by the engine build
COV_POINTS = dv/cov/ev_cover_points.sv
COV_SHORTFALLS = dv/cov/known_shortfalls.txt

# The register dump runs without the run flags, so it is built without coverage to keep
# it from writing a data file into the working folder
csr-regs-check: COV_BUILD_FLAGS =

# Data files of an earlier make would mix old line numbers into the figures, so a make
# that reports coverage starts from an empty folder
ifneq ($(filter coverage ci,$(MAKECMDGOALS)),)
$(shell rm -rf $(COV_RUN_DIR))
endif

.PHONY: coverage

coverage: test
	$(PYTHON) dv/cov/cov_report.py --exclude $(COV_EXCLUDE) --shortfalls $(COV_SHORTFALLS) \
		--covers $(COV_POINTS) --out $(COV_DIR)/report.txt $(COV_RUN_DIR)
