# ev_pwr: unit testbench, lint and structural elaboration

PWR_DIR = $(BUILD)/unit/pwr
PWR_FILELIST = rtl/pwr/ev_pwr.f
PWR_RTL = $(shell sed -e 's#//.*##' $(PWR_FILELIST))
PWR_TB_SRC = dv/unit/pwr/tb_ev_pwr.sv dv/unit/pwr/ev_pwr_tests.svh
PWR_TB_BIN = $(PWR_DIR)/tb_ev_pwr
PWR_TESTS = reset_run reset_stopped accept_idle deny_causes decision_window wake_stopped \
	gates_random gates_unused gates_asleep reset_in_quiesce random_handshakes

.PHONY: pwr-unit pwr-lint pwr-elab
TEST_TARGETS += pwr-unit
LINT_TARGETS += pwr-lint
ELAB_TARGETS += pwr-elab

$(PWR_TB_BIN): $(PWR_FILELIST) $(PWR_RTL) $(PWR_TB_SRC)
	@mkdir -p $(PWR_DIR)
	$(VERILATOR_SIM) --timescale 1ns/1ps --top-module tb_ev_pwr -Idv/unit/pwr --Mdir $(PWR_DIR)/obj \
		-o $(abspath $@) -f $(PWR_FILELIST) dv/unit/pwr/tb_ev_pwr.sv > $(PWR_DIR)/build.log 2>&1 \
		|| { tail -40 $(PWR_DIR)/build.log; exit 1; }

# Every test must print its own PASS line; a crash, a time-out or a missing line fails
pwr-unit: $(PWR_TB_BIN)
	@log=$(PWR_DIR)/run.log; \
	timeout 300 $(PWR_TB_BIN) $(SIM_RUN_FLAGS) > $$log 2>&1; status=$$?; \
	grep -E '^(PASS|FAIL|ERROR)|Assertion|%Error' $$log | head -30; \
	missing=0; for test in $(PWR_TESTS); do \
		grep -q "^PASS ev_pwr $$test:" $$log || { echo "pwr-unit: no PASS line for $$test"; missing=1; }; \
	done; \
	if [ $$status -ne 0 ] || [ $$missing -ne 0 ] || ! grep -q '^PASS ev_pwr:' $$log; then \
		echo "pwr-unit: FAIL (exit $$status, log $$log)"; exit 1; fi; \
	echo "pwr-unit: PASS"

pwr-lint:
	$(VERILATOR) --lint-only -Wall $(LINT_WAIVERS) -f $(PWR_FILELIST) --top-module ev_pwr
	slang -q -f $(PWR_FILELIST) --top ev_pwr
	@echo "pwr-lint: PASS"

pwr-elab:
	syn/elab.sh ev_pwr $(BUILD)/elab -f $(PWR_FILELIST)
