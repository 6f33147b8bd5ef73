# Top-level testbench: self-test of the memory model and register driver,
# then every top-level test on ev_top

TB_DIR = $(BUILD)/verif
TB_TIMEOUT = 900
# RECOVER (4096, 2048) with 4 KiB shards runs about 7.5 million cycles when it meets its target
TB_TIMEOUT_recover_perf = 3600
# VERIFY on random stripes runs about 2.5 million cycles
TB_TIMEOUT_verify_random = 3600
# REPAIR on random stripes takes about 600 s of CPU, close to the default limit when the
# cores are shared
TB_TIMEOUT_repair_random = 1800
# The decode stop-state tests take 420 to 440 s of CPU
TB_TIMEOUT_stop_states_recover = 1800
TB_TIMEOUT_stop_states_repair = 1800
# The edge sweeps run 18 copies of a decode stripe each
TB_TIMEOUT_recover_stop_last_chunk = 1800
TB_TIMEOUT_repair_stop_solve_end = 1800
TB_TIMEOUT_verify_stop_solve_end = 1800
# The largest rings take about 35,000 descriptors through the engine
TB_TIMEOUT_large_rings = 3600
# An elaboration $fatal (an illegal configuration) must stop the build despite -Wno-fatal.
# Verilator's push-down of selects takes half the conversion time of the whole engine and
# is left out.
TB_FLAGS = --timescale 1ns/1ps -Idv/tb -Idv/model -Werror-USERFATAL -fno-dfg-push-down-sels
# Compile jobs of the engine build, which the top-level tests wait for
TB_BUILD_JOBS ?= $(JOBS)
# The power tests read the clock enables and unit activity that ev_top feeds to
# ev_pwr. Each probe is built only when its net is declared in ev_top; a test
# that needs a missing probe fails and says so.
TB_FLAGS += $(if $(shell grep -sE 'logic\b.*\bgate_en\b' rtl/top/ev_top.sv),-DEV_TB_GATE_PROBES)
TB_FLAGS += $(if $(shell grep -sE 'logic\b.*\bunit_active\b' rtl/top/ev_top.sv),-DEV_TB_ACTIVITY_PROBES)
# The clock pins of the gated units are read by instance name, u_rdma to u_fix, and are
# probed only when all nine instances are there
TB_UNIT_PATTERN = ^\s*\) u_(rdma|wdma|spad|twid|xform|seq|loc|kes|fix) \($$
TB_UNIT_INSTANCES = $(shell grep -csE '$(TB_UNIT_PATTERN)' rtl/top/ev_top.sv)
TB_FLAGS += $(if $(filter 9,$(TB_UNIT_INSTANCES)),-DEV_TB_UNIT_CLOCK_PROBES)
TB_TOP_FILELIST = rtl/ev_top.f
TB_MODEL_SRC = dv/model/ev_model_pkg.sv
TB_IF_SRC = dv/tb/ev_tb_ctrl_if.sv dv/tb/ev_axi_if.sv dv/tb/ev_axil_if.sv
TB_PKG_SRC = $(wildcard dv/tb/*.svh dv/model/*.svh) dv/tb/ev_tb_pkg.sv $(TB_MODEL_SRC)
TB_SWEEP_PKG = dv/tb/ev_tb_sweep_pkg.sv
# Checks across units, bound into ev_top by every engine build, the sweep points included
TB_TOP_CHECKS = dv/tb/ev_top_rows_check.sv
TB_RTL_SRC = $(shell find rtl -name '*.sv' -o -name '*.svh' -o -name '*.f' 2>/dev/null)

TB_TESTS = encode_perf encode_4096 encode_shapes encode_random unaligned_page half_rate \
	zero_chunks all_queues cq_full irq_coalesce abort_busy abort_prefetched read_error \
	write_error fetch_error reset_traffic invalid_desc global_halt register_rules delta verify \
	recover repair recover_perf
TB_TESTS += recover_random recover_sizes recover_half_rate recover_invalid recover_errors \
	recover_failed recover_abort recover_reset recover_masked recover_refill delta_errors delta_stopped \
	verify_bound repair_random repair_beyond repair_limit repair_prefetch repair_stop \
	verify_random verify_stop verify_past_t one_parity
TB_TESTS += power_idle_gating power_quiesce power_wake power_deny power_flush power_race \
	power_reset host_small_jobs host_write_out host_write_bursts
TB_TESTS += decode_errors zero_stripe unaligned_shards wrr_credit abort_all reset_loaded
TB_TESTS += stop_states_encode stop_states_delta stop_states_verify stop_states_recover \
	stop_states_repair stop_states_repair_solve stop_states_reset
TB_TESTS += mixed_random host_addresses scheduler_enable decode_read_errors abort_rules \
	delta_read_errors
TB_TESTS += recover_stop_last_chunk repair_stop_solve_end verify_stop_solve_end \
	fetch_error_abort repair_far_beyond repair_located_rows
TB_TESTS += tail_rewind ring_accounting tail_withdraw
TB_TESTS += abort_fetch_error_record global_error_rules large_rings
TB_TESTS += long_rows
TB_TESTS += write_error_stop abort_slots_full abort_slots_loading error_slots_loading
TB_TESTS += write_error_repair write_error_verify write_error_two_shards write_error_status_off \
	write_error_next_jobs write_error_record write_error_abort
TB_TESTS += recover_fail_drain repair_fail_drain abort_fail_drain write_error_fail_drain \
	read_error_fail_drain
TB_TEST_RUNS = $(addprefix tb-test-,$(TB_TESTS))

.PHONY: tb-selftest tb-test $(TB_TEST_RUNS)
TEST_TARGETS += tb-selftest tb-test

tb-test: $(TB_TEST_RUNS)

# Memory model and register driver against small stubs, no engine needed
$(TB_DIR)/selftest/tb_selftest: $(TB_PKG_SRC) $(TB_IF_SRC) dv/tb/ev_selftest_pkg.sv \
		dv/tb/tb_selftest.sv rtl/pkg/ev_pkg.sv
	@mkdir -p $(TB_DIR)/selftest
	$(VERILATOR_SIM) $(TB_FLAGS) --top-module tb_selftest --Mdir $(TB_DIR)/selftest/obj \
		-o $(abspath $@) rtl/pkg/ev_pkg.sv $(TB_MODEL_SRC) $(TB_IF_SRC) dv/tb/ev_tb_pkg.sv \
		dv/tb/ev_selftest_pkg.sv dv/tb/tb_selftest.sv > $(TB_DIR)/selftest/build.log 2>&1 \
		|| { tail -40 $(TB_DIR)/selftest/build.log; exit 1; }

tb-selftest: $(TB_DIR)/selftest/tb_selftest
	@log=$(TB_DIR)/selftest/run.log; \
	timeout $(TB_TIMEOUT) $< $(SIM_RUN_FLAGS) > $$log 2>&1; status=$$?; \
	grep -E '^(PASS|FAIL|ERROR)|%Error' $$log | head -20; \
	if [ $$status -ne 0 ] || ! grep -q '^PASS selftest' $$log; then \
		echo "tb-selftest: FAIL (exit $$status)"; exit 1; fi

# The engine with the whole testbench; without the top-level file list there
# is nothing to test, which is a failure. Every test but recover_perf runs on the
# one build in top, which also carries the coverage instrumentation.
TB_TOP_SRC = -f $(TB_TOP_FILELIST) $(TB_MODEL_SRC) $(TB_IF_SRC) dv/tb/ev_tb_pkg.sv $(TB_SWEEP_PKG) \
	dv/tb/tb_top.sv $(TB_TOP_CHECKS) $(COV_POINTS) $(FORMAL_BIND)
$(TB_DIR)/top/tb_top: TB_THREADS = 1

# tb-test-recover_perf simulates 6.1 million cycles, more than every other test
# together, and was the longest chain of make ci. It runs on a build of its own
# without coverage instrumentation, built beside the shared one. Every line, branch
# and cover point it reaches is reached by the other top-level tests, so the
# coverage figures stay as they were.
#
# Its fast code is compiled at -O2, the other models' at -O1. Side by side on the shared
# machine at a load of 25 to 30, one thread, the engine runs 8,920 cycles per CPU second
# at -O2 against 5,090 at -O1, and the cold compile takes 1,508 CPU seconds against 836
# (two jobs). The whole run then took 621 CPU seconds. TB_PERF_THREADS stays at one,
# because at the same load two threads ran 990 cycles per second against 8,170 for one
# thread, using less than one core between them.
TB_PERF_TESTS = recover_perf
TB_PERF_THREADS ?= 1
TB_PERF_OPT_FAST ?= -O2
TB_PERF_BIN = $(TB_DIR)/perf/tb_top
$(TB_DIR)/perf/tb_top: TB_THREADS = $(TB_PERF_THREADS)
$(TB_DIR)/perf/tb_top: SIM_OPT_FAST = $(TB_PERF_OPT_FAST)
$(TB_DIR)/perf/tb_top: COV_BUILD_FLAGS =
$(addprefix tb-test-,$(TB_PERF_TESTS)): COV_RUN_FLAGS =

# Verilator makes as many files as the first -j says, so the group count is given here
$(TB_DIR)/top/tb_top $(TB_DIR)/perf/tb_top: SIM_GROUPS = --output-groups $(TB_BUILD_JOBS)
$(TB_DIR)/top/tb_top $(TB_DIR)/perf/tb_top: $(TB_PKG_SRC) $(TB_IF_SRC) $(TB_SWEEP_PKG) dv/tb/tb_top.sv \
		$(TB_RTL_SRC) $(TB_TOP_CHECKS) $(COV_POINTS) dv/cov/cov.vlt $(FORMAL_BIND)
	@test -f $(TB_TOP_FILELIST) || { echo "tb: $(TB_TOP_FILELIST) is missing, ev_top cannot be built"; exit 1; }
	@mkdir -p $(@D)
	$(VERILATOR_SIM) $(TB_FLAGS) --threads $(TB_THREADS) --build-jobs $(TB_BUILD_JOBS) \
		--verilate-jobs $(TB_BUILD_JOBS) --top-module tb_top --Mdir $(@D)/obj -o $(abspath $@) \
		$(TB_TOP_SRC) > $(@D)/build.log 2>&1 || { tail -40 $(@D)/build.log; exit 1; }

# Run of one test on binary $(1). Each test prints its own PASS line and its
# measured figures; a crash, a time-out or a missing line fails. A test named in
# the known-failures list still runs, and passes the target only when it fails in
# exactly the listed way. It fails the target if it passes, so that the list stays true.
TB_KNOWN_FAILURES = dv/tb/known_failures.txt
# A failing run stops before Verilator writes its coverage, which would leave an empty
# file that the coverage report rejects, so a listed test runs without coverage
TB_KNOWN_FAILING := $(shell sed -n 's/^\([a-z0-9_-]*\) .*/\1/p' $(TB_KNOWN_FAILURES))
$(addprefix tb-test-,$(TB_KNOWN_FAILING)): COV_RUN_FLAGS =

# Sets stray to the way a listed run differs from its line in the list, or to nothing
# when it failed exactly as listed: $(1) log, $(2) name in the list, $(3) exit status,
# $(4) test. The run must end on the testbench's own FAIL line for one error (a $fatal
# of tb_top, exit status 1), and its one ERROR line must match the listed pattern as a
# whole. Any other ERROR, FAIL, %Error or %Fatal line, an assertion for one, fails it.
define known_failure_check
signature=$$(sed -n "s/^$(2) //p" $(TB_KNOWN_FAILURES)); \
if [ -z "$$signature" ]; then stray="listed without a failure pattern"; \
elif [ ! -f $(1) ]; then stray="no log"; \
else \
	stray=$$(signature="$$signature" awk -v test="$(4)" -v status="$(3)" ' \
		function differ(why) { if (stray == "") stray = why } \
		/^ERROR/ { \
			errors++; \
			if (errors > 1) differ("second ERROR line: " $$0); \
			else if ($$0 !~ ("^(" ENVIRON["signature"] ")$$")) differ("ERROR line not listed: " $$0); \
			next; \
		} \
		!closed && /%Fatal: / && $$0 ~ (": FAIL " test ": 1 errors$$") { \
			closed = 1; \
			match($$0, /%Fatal: [^ ]+:[0-9]+:/); \
			where = substr($$0, RSTART + 8, RLENGTH - 8); \
			next; \
		} \
		closed == 1 && /^%Error: [^ ]+:[0-9]+: Verilog \$$stop$$/ { \
			file = $$2; \
			sub(/.*\//, "", file); \
			if (file == where) { closed = 2; next } \
		} \
		/^(PASS|FAIL)|%Error|%Fatal/ { differ($$0) } \
		END { \
			if (status == 124) differ("time-out"); \
			else if (status != 1) differ("exit " status); \
			if (errors == 0) differ("no ERROR line"); \
			if (closed != 2) differ("no FAIL line of the testbench"); \
			print stray; \
		}' $(1) || echo "the log or the listed pattern cannot be read"); \
fi;
endef

define tb_run
	@log=$(TB_DIR)/$*.log; \
	timeout $(or $(TB_TIMEOUT_$*),$(TB_TIMEOUT)) $(1) $(SIM_RUN_FLAGS) +test=$* > $$log 2>&1; status=$$?; \
	grep -E '^(PASS|FAIL|MEASURE)|%Error|%Fatal' $$log | head -20; \
	grep -E '^ERROR' $$log | head -10; \
	known=$$(grep -E '^$*( |$$)' $(TB_KNOWN_FAILURES)); \
	if [ $$status -eq 0 ] && grep -qE '^PASS $*( |$$)' $$log; then \
		if [ -n "$$known" ]; then echo "tb-test-$*: unexpected pass, listed as: $$known"; exit 1; fi; \
	elif [ -n "$$known" ]; then \
		$(call known_failure_check,$$log,$*,$$status,$*) \
		if [ -n "$$stray" ]; then \
			echo "tb-test-$*: FAIL, not the listed failure ($$stray; log $$log)"; exit 1; fi; \
		echo "tb-test-$*: known failure ($$known)"; \
	else \
		echo "tb-test-$*: FAIL (exit $$status, log $$log)"; exit 1; \
	fi
endef

$(filter-out $(addprefix tb-test-,$(TB_PERF_TESTS)),$(TB_TEST_RUNS)): tb-test-%: $(TB_DIR)/top/tb_top \
		$(TB_KNOWN_FAILURES)
	$(call tb_run,$<)

# The perf build and its run are one recipe, so that the run starts as soon as the build
# is done and not when make next comes round to it
$(addprefix tb-test-,$(TB_PERF_TESTS)): tb-test-%: $(TB_KNOWN_FAILURES)
	@$(MAKE) --no-print-directory $(TB_PERF_BIN)
	$(call tb_run,$(TB_PERF_BIN))

# Configuration sweep. tb_top is rebuilt for each point of m, lanes and largest
# lg N (named m16-l32-g9 and so on) and runs every job type on stripes sized to
# the build: ENCODE, DELTA, RECOVER and REPAIR from the sweep package,
# verify_random, whose codes follow the build, and invalid_desc.
# make sweep runs every point and is not part of make test; sweep-ci runs a
# subset in make test. Each run leaves a result file and never stops make, so
# that every point runs; the summary fails when any run failed or left no
# result. The known-failures list applies with names like sweep-m8-l4-g7-invalid_desc.
SWEEP_DIR = $(BUILD)/sweep
SWEEP_BUILD_JOBS ?= 2
SWEEP_TESTS = encode_sweep invalid_desc delta_sweep verify_random recover_sweep repair_sweep \
	long_rows_sweep
SWEEP_LANES = 4 8 16 32
sweep_points = $(foreach lanes,$(SWEEP_LANES),$(foreach lg,$(2),m$(1)-l$(lanes)-g$(lg)))
SWEEP_POINTS = $(call sweep_points,8,6 7) $(call sweep_points,16,6 7 8 9 10 11 12)
SWEEP_CI_POINTS = m8-l4-g7 m16-l32-g9 m16-l8-g6

sweep_field = $(patsubst $(2)%,%,$(word $(3),$(subst -, ,$(1))))
sweep_runs = $(foreach point,$(1),$(foreach test,$(SWEEP_TESTS),$(point)-$(test)))
SWEEP_RUNS = $(addprefix sweep-,$(call sweep_runs,$(SWEEP_POINTS)))

.PHONY: sweep sweep-ci $(SWEEP_RUNS)
TEST_TARGETS += sweep-ci

sweep: $(SWEEP_RUNS)
	@$(call sweep_report,$(call sweep_runs,$(SWEEP_POINTS)),sweep)

sweep-ci: $(addprefix sweep-,$(call sweep_runs,$(SWEEP_CI_POINTS)))
	@$(call sweep_report,$(call sweep_runs,$(SWEEP_CI_POINTS)),sweep-ci)

# The write-out of the tiles that passed, after a later tile fails its check, at the
# layout build's point and at m = 8 with the smallest N. fail_drain_sweep can run at
# any point as sweep-POINT-fail_drain_sweep, and make test runs it at these two.
SWEEP_DRAIN_POINTS = m16-l4-g8 m8-l4-g6
SWEEP_DRAIN_RUNS = $(addsuffix -fail_drain_sweep,$(SWEEP_DRAIN_POINTS))

.PHONY: sweep-fail-drain $(addprefix sweep-,$(addsuffix -fail_drain_sweep,$(SWEEP_POINTS)))
TEST_TARGETS += sweep-fail-drain

sweep-fail-drain: $(addprefix sweep-,$(SWEEP_DRAIN_RUNS))
	@$(call sweep_report,$(SWEEP_DRAIN_RUNS),sweep-fail-drain)

# A build that fails leaves no binary, and its runs record the failure
$(SWEEP_DIR)/%/tb_top: JOBS = $(SWEEP_BUILD_JOBS)
$(SWEEP_DIR)/%/tb_top: SIM_GROUPS =
$(SWEEP_DIR)/%/tb_top: $(TB_PKG_SRC) $(TB_IF_SRC) $(TB_SWEEP_PKG) dv/tb/tb_top.sv $(TB_RTL_SRC) \
		$(TB_TOP_CHECKS)
	@mkdir -p $(@D)
	@rm -f $@
	@if [ ! -f $(TB_TOP_FILELIST) ]; then \
		echo "$(TB_TOP_FILELIST) is missing, ev_top cannot be built" > $(@D)/build.log; \
	elif ! $(VERILATOR_SIM) $(TB_FLAGS) --top-module tb_top --Mdir $(@D)/obj \
		-DEV_SWEEP_M=$(call sweep_field,$*,m,1) -DEV_SWEEP_LANES=$(call sweep_field,$*,l,2) \
		-DEV_SWEEP_LG_N=$(call sweep_field,$*,g,3) -o $(abspath $@) -f $(TB_TOP_FILELIST) \
		$(TB_MODEL_SRC) $(TB_IF_SRC) dv/tb/ev_tb_pkg.sv $(TB_SWEEP_PKG) dv/tb/tb_top.sv \
		$(TB_TOP_CHECKS) > $(@D)/build.log 2>&1; then \
		rm -f $@; echo "sweep $*: build failed (log $(@D)/build.log)"; \
	fi

# make sweep builds the points in order, each after the one two places before it, so
# that at -j2 the runs of a point start as soon as it is built. Make would otherwise start
# every build before the first run, and a sweep stopped part way would have run nothing.
# Its coverage is not collected, because only make coverage reports it.
ifneq ($(filter sweep,$(MAKECMDGOALS)),)
sweep_pairs = $(filter-out :%,$(join $(wordlist 3,$(words $(SWEEP_POINTS)),$(SWEEP_POINTS)),\
	$(addprefix :,$(addsuffix :,$(SWEEP_POINTS)))))
$(foreach pair,$(sweep_pairs),$(eval $(SWEEP_DIR)/$(word 1,$(subst :, ,$(pair)))/tb_top: \
	| $(SWEEP_DIR)/$(word 2,$(subst :, ,$(pair)))/tb_top))
$(SWEEP_DIR)/%/tb_top: COV_BUILD_FLAGS =
$(SWEEP_RUNS): COV_RUN_FLAGS =
endif

# Run recipe of one point and test: $(1) point, $(2) test
define sweep_run
	@dir=$(SWEEP_DIR)/$(1); log=$$dir/$(2).log; result=$$dir/$(2).result; rm -f $$result; \
	if [ ! -x $$dir/tb_top ]; then \
		echo "FAIL build failed, $$(grep -m1 -E '%Error|%Fatal|missing' $$dir/build.log)" > $$result; \
	else \
		timeout $(or $(TB_TIMEOUT_$(2)),$(TB_TIMEOUT)) $$dir/tb_top $(SIM_RUN_FLAGS) +test=$(2) > $$log 2>&1; status=$$?; \
		if [ $$status -eq 0 ] && grep -qE '^PASS $(2)( |$$)' $$log; then echo "PASS" > $$result; \
		else echo "FAIL exit $$status, $$(grep -m1 -E '^ERROR|%Error|%Fatal' $$log)" > $$result; fi; \
	fi; \
	echo "sweep-$(1)-$(2): $$(cat $$result)"
endef

define sweep_rule
$(addprefix sweep-,$(addsuffix -$(1),$(SWEEP_POINTS))): sweep-%-$(1): $(SWEEP_DIR)/%/tb_top
	$$(call sweep_run,$$*,$(1))
endef
$(foreach test,$(SWEEP_TESTS) fail_drain_sweep,$(eval $(call sweep_rule,$(test))))

# Summary of runs $(1) for target $(2), with the known-failures rules of tb-test
define sweep_report
	failed=0; passed=0; \
	for run in $(1); do \
		result=$$(cat $(SWEEP_DIR)/$${run%-*}/$${run##*-}.result 2>/dev/null || echo "FAIL no result"); \
		known=$$(grep -E "^sweep-$$run( |$$)" $(TB_KNOWN_FAILURES)); \
		if [ "$$result" = PASS ]; then \
			if [ -n "$$known" ]; then echo "$$run: unexpected pass, listed as: $$known"; failed=$$((failed + 1)); \
			else passed=$$((passed + 1)); fi; \
		elif [ -n "$$known" ]; then \
			status=$$(echo "$$result" | sed -n 's/^FAIL exit \([0-9]*\),.*/\1/p'); \
			$(call known_failure_check,$(SWEEP_DIR)/$${run%-*}/$${run##*-}.log,sweep-$$run,$$status,$${run##*-}) \
			if [ -z "$$status" ]; then stray="$$result"; fi; \
			if [ -n "$$stray" ]; then \
				echo "$$run: FAIL, not the listed failure ($$stray)"; failed=$$((failed + 1)); \
			else echo "$$run: known failure ($$known)"; fi; \
		else echo "$$run: $$result"; failed=$$((failed + 1)); fi; \
	done; \
	echo "$(2): $$passed runs passed, $$failed failed"; \
	[ $$failed -eq 0 ]
endef
