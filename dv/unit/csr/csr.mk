# ev_csr: unit testbench, register header consistency and unit lint

CSR_DIR = $(BUILD)/csr
CSR_FILELIST = rtl/csr/ev_csr.f
CSR_RTL = $(shell sed -e 's/\#.*//' $(CSR_FILELIST) 2>/dev/null)
CSR_PKG = rtl/pkg/ev_pkg.sv
CSR_TB_DIR = dv/unit/csr
CSR_TB_SRC = dv/tb/ev_tb_log.svh $(wildcard $(CSR_TB_DIR)/*.sv $(CSR_TB_DIR)/*.svh)
CSR_TB_BIN = $(CSR_DIR)/tb_ev_csr
CSR_TIMEOUT = 600
CSR_TESTS = regs rings cq_full overlap wrr abort abort_grant fetch_error write_errors coalescing hold reset random \
	tail_rewind halt_clear tail_race
CSR_TEST_RUNS = $(addprefix csr-test-,$(CSR_TESTS))

.PHONY: csr-test csr-regs-check csr-lint csr-elab $(CSR_TEST_RUNS)
TEST_TARGETS += csr-test csr-regs-check
LINT_TARGETS += csr-lint
ELAB_TARGETS += csr-elab

csr-test: $(CSR_TEST_RUNS)

$(CSR_TB_BIN): $(CSR_FILELIST) $(CSR_RTL) $(CSR_PKG) $(CSR_TB_SRC)
	@mkdir -p $(CSR_DIR)
	$(VERILATOR_SIM) --timescale 1ns/1ps --top-module tb_ev_csr -Idv/tb -I$(CSR_TB_DIR) --Mdir $(CSR_DIR)/obj \
		-o $(abspath $@) $(CSR_PKG) -f $(CSR_FILELIST) $(CSR_TB_DIR)/ev_csr_unit_if.sv \
		$(CSR_TB_DIR)/tb_ev_csr.sv > $(CSR_DIR)/build.log 2>&1 \
		|| { tail -40 $(CSR_DIR)/build.log; exit 1; }

# Each run must print its own PASS line; a crash, a time-out or a missing line fails.
# The known-failures list does not apply here, so a csr-test line in it fails the run.
$(CSR_TEST_RUNS): csr-test-%: $(CSR_TB_BIN) dv/tb/known_failures.txt
	@log=$(CSR_DIR)/$*.log; \
	timeout $(CSR_TIMEOUT) $(CSR_TB_BIN) $(SIM_RUN_FLAGS) $(CSR_RUN_FLAGS_$*) +TEST=$* > $$log 2>&1; \
	status=$$?; \
	grep -E '^(PASS|FAIL|ERROR)|Assertion|%Error' $$log | head -20; \
	if grep -qE '^csr-test-$*( |$$)' dv/tb/known_failures.txt; then \
		echo "csr-test-$*: FAIL, listed in dv/tb/known_failures.txt, which the unit tests do not read"; exit 1; \
	elif [ $$status -ne 0 ] || ! grep -q '^PASS ev_csr $*:' $$log; then \
		echo "csr-test-$*: FAIL (exit $$status)"; exit 1; \
	fi

# The C header and the RTL must print the same offsets, fields, codes and layouts
csr-regs-check: $(CSR_FILELIST) $(CSR_PKG) sw/ev_regs.h $(CSR_TB_DIR)/ev_regs_dump.c \
		$(CSR_TB_DIR)/ev_regs_dump.sv
	@mkdir -p $(CSR_DIR)/regs
	gcc -std=c11 -Wall -Wextra -Werror -O1 -Isw $(CSR_TB_DIR)/ev_regs_dump.c \
		-o $(CSR_DIR)/regs/dump_c
	$(VERILATOR_SIM) --top-module ev_regs_dump --Mdir $(CSR_DIR)/regs/obj \
		-o $(abspath $(CSR_DIR))/regs/dump_sv $(CSR_PKG) rtl/csr/ev_csr_regs_pkg.sv \
		$(CSR_TB_DIR)/ev_regs_dump.sv > $(CSR_DIR)/regs/build.log 2>&1 \
		|| { tail -40 $(CSR_DIR)/regs/build.log; exit 1; }
	$(CSR_DIR)/regs/dump_c | sort > $(CSR_DIR)/regs/c.txt
	$(CSR_DIR)/regs/dump_sv | grep -v '^- ' | sort > $(CSR_DIR)/regs/sv.txt
	@test $$(wc -l < $(CSR_DIR)/regs/c.txt) -gt 100 || { echo "csr-regs-check: C dump too short"; exit 1; }
	@diff $(CSR_DIR)/regs/c.txt $(CSR_DIR)/regs/sv.txt \
		|| { echo "csr-regs-check: FAIL, sw/ev_regs.h and the RTL differ"; exit 1; }
	@echo "csr-regs-check: PASS ($$(wc -l < $(CSR_DIR)/regs/c.txt) lines match)"

csr-lint: $(CSR_FILELIST)
	$(VERILATOR) --lint-only -Wall $(LINT_WAIVERS) $(CSR_PKG) -f $(CSR_FILELIST) --top-module ev_csr
	slang -q $(CSR_PKG) -f $(CSR_FILELIST) --top ev_csr
	@echo "csr-lint: PASS"

# No latch, no combinational loop, no undriven or multiply driven net
csr-elab: $(CSR_FILELIST) $(CSR_RTL) $(CSR_PKG)
	@mkdir -p $(CSR_DIR)
	yosys -p "read_slang $(CSR_PKG) $(CSR_RTL) --top ev_csr -DSYNTHESIS; hierarchy -top ev_csr; \
		proc; select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr; flatten; opt; \
		check -assert" > $(CSR_DIR)/elab.log 2>&1 || { tail -30 $(CSR_DIR)/elab.log; exit 1; }
	@echo "csr-elab: PASS"
