# Line and toggle coverage of the top-level tests, per unit (make coverage, not in make test)

COV_DIR = $(BUILD)/cov
COV_TIMEOUT = 1800
# Tests that run in a few minutes with coverage on and reach every job type and unit
COV_TESTS ?= encode_shapes encode_random unaligned_page zero_chunks all_queues irq_coalesce \
	abort_busy abort_prefetched read_error write_error fetch_error reset_traffic invalid_desc \
	global_halt register_rules delta delta_errors verify verify_bound recover recover_errors \
	recover_abort recover_invalid repair repair_limit repair_beyond power_idle_gating \
	power_quiesce power_wake power_deny power_flush power_reset host_write_bursts
COV_UNITS = csr rdma wdma xform seq loc kes fix pwr
COV_FLAGS = --coverage-line --coverage-toggle dv/cov/cov.vlt
COV_RUNS = $(addprefix $(COV_DIR)/,$(addsuffix .dat,$(COV_TESTS)))
# Sources of the build, listed here because this file is read before the testbench's
COV_SRC = $(wildcard dv/tb/*.sv dv/tb/*.svh dv/model/*.sv dv/model/*.svh) \
	$(shell find rtl -name '*.sv' -o -name '*.svh' -o -name '*.f' 2>/dev/null)

.PHONY: coverage

coverage: $(COV_DIR)/report.txt
	@cat $<

$(COV_DIR)/tb_top: $(COV_SRC) dv/cov/cov.vlt
	@test -f $(TB_TOP_FILELIST) || { echo "coverage: $(TB_TOP_FILELIST) is missing"; exit 1; }
	@mkdir -p $(COV_DIR)
	$(VERILATOR_SIM) $(COV_FLAGS) $(TB_FLAGS) --top-module tb_top --Mdir $(COV_DIR)/obj \
		-o $(abspath $@) -f $(TB_TOP_FILELIST) $(TB_MODEL_SRC) $(TB_IF_SRC) dv/tb/ev_tb_pkg.sv \
		$(TB_SWEEP_PKG) dv/tb/tb_top.sv > $(COV_DIR)/build.log 2>&1 \
		|| { tail -40 $(COV_DIR)/build.log; exit 1; }

# A run that fails still leaves its coverage, but the flow fails on it, as it does
# on a run that leaves no file or an empty one
$(COV_RUNS): $(COV_DIR)/%.dat: $(COV_DIR)/tb_top
	@rm -f $@
	@timeout $(COV_TIMEOUT) $< $(SIM_RUN_FLAGS) +test=$* +verilator+coverage+file+$@ \
		> $(COV_DIR)/$*.log 2>&1; status=$$?; \
	if [ $$status -ne 0 ] || ! grep -qE '^PASS $*( |$$)' $(COV_DIR)/$*.log; then \
		echo "coverage run $*: FAIL (exit $$status, log $(COV_DIR)/$*.log)"; exit 1; fi; \
	if [ ! -s $@ ]; then echo "coverage run $*: no coverage file $@"; exit 1; fi; \
	echo "coverage run $*: done"

$(COV_DIR)/merged.dat: $(COV_RUNS)
	verilator_coverage --write $@ $^
	@test -s $@ || { echo "coverage: merged file $@ is empty"; exit 1; }

$(COV_DIR)/report.txt: $(COV_DIR)/merged.dat dv/cov/cov_report.py
	$(PYTHON) dv/cov/cov_report.py --units "$(COV_UNITS)" --detail "seq kes" \
		--tests "$(COV_TESTS)" $< > $@.tmp && mv $@.tmp $@
