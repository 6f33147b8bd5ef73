# ev_seq unit: lint of the unit and its testbench runs

SEQ_DIR = $(BUILD)/seq
SEQ_F = rtl/seq/ev_seq.f
SEQ_RTL = $(shell sed -n 's/^\([^+#].*\.sv\)$$/\1/p' $(SEQ_F))
SEQ_STOP_TB = dv/unit/seq/ev_seq_stop_tb.sv
SEQ_TB_SRC = $(filter-out $(SEQ_STOP_TB),$(wildcard dv/unit/seq/*.sv dv/unit/seq/*.svh))
SEQ_MODEL_SRC = $(wildcard dv/model/*.sv dv/model/*.svh)
SEQ_TIMEOUT = 300

# Tests of each build: the default build and the reduced layout build
SEQ_TESTS_DEFAULT = directed zero random invalid errors write_fail read_fail abort reset perf pbuf
SEQ_TESTS_LAYOUT = directed zero random invalid errors write_fail read_fail abort reset pbuf
SEQ_RUNS_DEFAULT = $(addprefix test-seq-default-,$(SEQ_TESTS_DEFAULT))
SEQ_RUNS_LAYOUT = $(addprefix test-seq-layout-,$(SEQ_TESTS_LAYOUT))
# Tests of the stop testbench beside its sweep (test-seq-stop): the write-out drain of a
# decode job that fails its check, the events that cut that drain, also in its last
# cycles, and the other stops with a write-out outstanding
SEQ_TESTS_STOP = failed_drain failed_cut failed_cut_end other_stops
SEQ_RUNS_STOP = $(addprefix test-seq-stop-,$(SEQ_TESTS_STOP))
SEQ_RUNS = $(SEQ_RUNS_DEFAULT) $(SEQ_RUNS_LAYOUT) test-seq-stop $(SEQ_RUNS_STOP)

.PHONY: lint-seq test-seq $(SEQ_RUNS)
LINT_TARGETS += lint-seq
TEST_TARGETS += test-seq

lint-seq: $(SEQ_F) $(SEQ_RTL)
	@mkdir -p $(SEQ_DIR)
	$(VERILATOR) --lint-only -Wall --top-module ev_seq_lint_top -f $(SEQ_F) \
		dv/unit/seq/ev_seq_lint.vlt dv/unit/seq/ev_seq_lint_top.sv
	$(VERILATOR) --lint-only -Wall --top-module ev_seq_lint_top -f $(SEQ_F) -DEV_SEQ_LINT_LAYOUT \
		dv/unit/seq/ev_seq_lint.vlt dv/unit/seq/ev_seq_lint_top.sv
	slang -q -f $(SEQ_F) dv/unit/seq/ev_seq_lint_top.sv --top ev_seq_lint_top
	slang -q -f $(SEQ_F) -DEV_SEQ_LINT_LAYOUT dv/unit/seq/ev_seq_lint_top.sv --top ev_seq_lint_top

test-seq: $(SEQ_RUNS)

# The ev_seq_route checker is bound here as in tb_top
$(SEQ_DIR)/default/ev_seq_tb: $(SEQ_F) $(SEQ_RTL) $(SEQ_TB_SRC) $(SEQ_MODEL_SRC) $(FORMAL_BIND_ROUTE)
	@mkdir -p $(SEQ_DIR)/default
	$(VERILATOR_SIM) --top-module ev_seq_tb -Idv/model -Idv/unit/seq --Mdir $(SEQ_DIR)/default/obj \
		-o $(abspath $@) -f $(SEQ_F) dv/model/ev_model_pkg.sv dv/unit/seq/ev_seq_tb.sv \
		$(FORMAL_BIND_ROUTE) \
		> $(SEQ_DIR)/default/build.log 2>&1 || { tail -40 $(SEQ_DIR)/default/build.log; exit 1; }

$(SEQ_DIR)/layout/ev_seq_tb: $(SEQ_F) $(SEQ_RTL) $(SEQ_TB_SRC) $(SEQ_MODEL_SRC) $(FORMAL_BIND_ROUTE)
	@mkdir -p $(SEQ_DIR)/layout
	$(VERILATOR_SIM) --top-module ev_seq_tb -Idv/model -Idv/unit/seq --Mdir $(SEQ_DIR)/layout/obj \
		-DEV_SEQ_TB_LAYOUT -o $(abspath $@) -f $(SEQ_F) dv/model/ev_model_pkg.sv \
		dv/unit/seq/ev_seq_tb.sv $(FORMAL_BIND_ROUTE) \
		> $(SEQ_DIR)/layout/build.log 2>&1 || { tail -40 $(SEQ_DIR)/layout/build.log; exit 1; }

# Each run must print its own PASS line; a crash, a time-out or a missing line fails
$(SEQ_RUNS_DEFAULT): test-seq-default-%: $(SEQ_DIR)/default/ev_seq_tb
	@log=$(SEQ_DIR)/default/$*.log; \
	timeout $(SEQ_TIMEOUT) $< $(SIM_RUN_FLAGS) +test=$* > $$log 2>&1; status=$$?; \
	grep -E 'ERROR|PASS|FAIL|perf:|Assertion' $$log | head -30; \
	if [ $$status -ne 0 ] || ! grep -q "ev_seq_tb: $*: PASS" $$log; then \
		echo "test-seq-default-$*: FAIL (exit $$status)"; exit 1; fi

$(SEQ_RUNS_LAYOUT): test-seq-layout-%: $(SEQ_DIR)/layout/ev_seq_tb
	@log=$(SEQ_DIR)/layout/$*.log; \
	timeout $(SEQ_TIMEOUT) $< $(SIM_RUN_FLAGS) +test=$* > $$log 2>&1; status=$$?; \
	grep -E 'ERROR|PASS|FAIL|perf:|Assertion' $$log | head -30; \
	if [ $$status -ne 0 ] || ! grep -q "ev_seq_tb: $*: PASS" $$log; then \
		echo "test-seq-layout-$*: FAIL (exit $$status)"; exit 1; fi

# Stop swept across the end of a solve, ev_seq at the layout build among behavioural
# neighbours. Any %Error line fails the run.
$(SEQ_DIR)/stop/ev_seq_stop_tb: $(SEQ_F) $(SEQ_RTL) $(SEQ_STOP_TB)
	@mkdir -p $(SEQ_DIR)/stop
	$(VERILATOR_SIM) --top-module ev_seq_stop_tb --Mdir $(SEQ_DIR)/stop/obj \
		-o $(abspath $@) -f $(SEQ_F) $(SEQ_STOP_TB) \
		> $(SEQ_DIR)/stop/build.log 2>&1 || { tail -40 $(SEQ_DIR)/stop/build.log; exit 1; }

test-seq-stop: $(SEQ_DIR)/stop/ev_seq_stop_tb
	@log=$(SEQ_DIR)/stop/run.log; \
	timeout $(SEQ_TIMEOUT) $< $(SIM_RUN_FLAGS) > $$log 2>&1; status=$$?; \
	grep -E 'ERROR|PASS|FAIL|Assertion|%Error|job_stop_o' $$log | head -30; \
	if [ $$status -ne 0 ] || grep -q '%Error' $$log || ! grep -q 'ev_seq_stop_tb: PASS' $$log; then \
		echo "test-seq-stop: FAIL (exit $$status)"; exit 1; fi

$(SEQ_RUNS_STOP): test-seq-stop-%: $(SEQ_DIR)/stop/ev_seq_stop_tb
	@log=$(SEQ_DIR)/stop/$*.log; \
	timeout $(SEQ_TIMEOUT) $< $(SIM_RUN_FLAGS) +test=$* > $$log 2>&1; status=$$?; \
	grep -E 'ERROR|PASS|FAIL|Assertion|%Error|ev_seq_stop_tb: $*:' $$log | head -30; \
	if [ $$status -ne 0 ] || grep -q '%Error' $$log || ! grep -q "ev_seq_stop_tb: $*: PASS" $$log; then \
		echo "test-seq-stop-$*: FAIL (exit $$status)"; exit 1; fi
