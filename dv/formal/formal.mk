# SymbiYosys proofs: make formal runs every proof that a fragment adds to FORMAL_TARGETS

FORMAL_TARGETS += formal-bank-map
SBY ?= sby

# Checkers of the proofs that the simulation builds bind into the design
FORMAL_BIND_ROUTE = dv/formal/route/ev_seq_route_props.sv dv/formal/route/ev_seq_route_bind.sv
FORMAL_BIND_WDMA = dv/formal/wdma/ev_wdma_props.sv dv/formal/wdma/ev_wdma_bind.sv
FORMAL_BIND = $(FORMAL_BIND_ROUTE) $(FORMAL_BIND_WDMA)

.PHONY: formal formal-bank-map

# One SymbiYosys task: sby file, task, work folder and limit in seconds. It must end in
# PASS; a failure, an unknown result or a time-out fails the target. The limit is CPU
# time per process (ulimit -t), so that a shared machine does not turn a slow run into a
# failure, and the wall clock is cut at FORMAL_WALL_FACTOR times the limit.
# The process time of an abc pdr task on the same files changes from run to run by more
# than ten times (abort_owner 25 s in one run, past 1,800 s in another), so a task that
# ends with no result at all, neither PASS nor FAIL, runs once more. A counterexample
# fails at once, and a second run without a result fails the target.
FORMAL_WALL_FACTOR ?= 3
define formal_task
	@mkdir -p $(3)
	@log=$(3)/$(2).log; \
	for attempt in 1 2; do \
		( ulimit -t $(4); timeout $$(( $(FORMAL_WALL_FACTOR) * $(4) )) $(SBY) -f -d $(3)/$(2) $(1) $(2) ) > $$log 2>&1; \
		if grep -qE 'DONE \((PASS|FAIL)' $$log || [ $$attempt -eq 2 ]; then break; fi; \
		mv $$log $$log.first; \
		echo "$(notdir $(3)) $(2): no result in the first run (log $$log.first), running it again"; \
	done; \
	if grep -q 'DONE (PASS, rc=0)' $$log; then \
		echo "$(notdir $(3)) $(2): PASS in $$(sed -n 's/.*Elapsed clock time.*(\([0-9]*\))$$/\1/p' $$log | head -1) s" \
			"($$(sed -n 's/.*Elapsed process time.*(\([0-9]*\))$$/\1/p' $$log | head -1) s process)"; \
	else \
		grep -E 'summary|DONE|ERROR|Error' $$log | tail -20; \
		echo "$(notdir $(3)) $(2): FAIL (limit $(4) s, log $$log)"; exit 1; \
	fi
endef

# Recipe-time expansion, because fragments included later still append to FORMAL_TARGETS
formal:
	@$(MAKE) --no-print-directory $(FORMAL_TARGETS)
	@echo "make formal: $(words $(FORMAL_TARGETS)) proof groups passed"

# The proofs that CI runs: every task of make formal, each its own make target, so that
# make -j runs them side by side, and -k so that every task reports. A fragment adds its
# CI targets to FORMAL_CI_TARGETS, which name a task bounded in CI where make formal runs
# it without a bound or deeper. The long tasks are named first so that they start first
# and the short ones fill in around them.
FORMAL_CI_JOBS ?= 8
FORMAL_CI_TARGETS += formal-bank-map
FORMAL_CI_FIRST = formal-ring-pdr_q2_r2_record_order formal-ring-bmc_q2_r4_ci \
	formal-ring-bmc_q2_r2 formal-ring-pdr_q2_r2_ack_clean formal-ring-pdr_q2_r2_fetch_enabled \
	formal-ring-pdr_q2_r2_abort_owner formal-ring-pdr_q2_r2_dispatch_enabled \
	formal-ring-cover_q2_r2 formal-ring-pdr_q2_r2_record_owner \
	formal-ring-pdr_q2_r2_abort_forward formal-ring-pdr_q2_r2_dispatch_entry \
	formal-wdma-bmc formal-ring-bmc_q3_r2 formal-wdma-data

.PHONY: formal-ci
formal-ci:
	@start=$$(date +%s); \
	$(MAKE) --no-print-directory -k -j$(FORMAL_CI_JOBS) $(FORMAL_CI_FIRST) $(FORMAL_CI_TARGETS) || exit 1; \
	echo "make formal-ci: every task passed in $$(( $$(date +%s) - start )) s" \
		"with $(FORMAL_CI_JOBS) jobs, load $$(cut -d' ' -f1-3 /proc/loadavg)"

# Bank map: all tasks must report PASS, an error or unknown result fails the target
formal-bank-map:
	@mkdir -p $(BUILD)/formal
	$(SBY) -f dv/formal/bank_map/bank_map.sby --prefix $(BUILD)/formal/bank_map \
		> $(BUILD)/formal/bank_map.log 2>&1 || { tail -40 $(BUILD)/formal/bank_map.log; exit 1; }
	@tasks=$$($(SBY) --dumptasks dv/formal/bank_map/bank_map.sby | wc -l); \
	passed=$$(grep -c 'DONE (PASS, rc=0)' $(BUILD)/formal/bank_map.log); \
	echo "formal-bank-map: $$passed of $$tasks tasks passed"; \
	test "$$tasks" -gt 0 && test "$$passed" -eq "$$tasks"

# The two shipped builds only (4 and 16 lanes, m = 16), for make test
BANK_MAP_QUICK_TASKS := lanes4_m16 lanes16_m16

.PHONY: formal-bank-map-quick
formal-bank-map-quick:
	@mkdir -p $(BUILD)/formal
	$(SBY) -f dv/formal/bank_map/bank_map.sby --prefix $(BUILD)/formal/bank_map_quick \
		$(BANK_MAP_QUICK_TASKS) > $(BUILD)/formal/bank_map_quick.log 2>&1 \
		|| { tail -40 $(BUILD)/formal/bank_map_quick.log; exit 1; }
	@passed=$$(grep -c 'DONE (PASS, rc=0)' $(BUILD)/formal/bank_map_quick.log); \
	echo "formal-bank-map-quick: $$passed of $(words $(BANK_MAP_QUICK_TASKS)) tasks passed"; \
	test "$$passed" -eq $(words $(BANK_MAP_QUICK_TASKS))

TEST_TARGETS += formal-bank-map-quick
