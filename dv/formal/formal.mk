# SymbiYosys proofs: make formal runs every proof that a fragment adds to FORMAL_TARGETS

FORMAL_TARGETS += formal-bank-map
SBY ?= sby

# Checkers of the proofs that the simulation builds bind into the design
FORMAL_BIND_ROUTE = dv/formal/route/ev_seq_route_props.sv dv/formal/route/ev_seq_route_bind.sv
FORMAL_BIND_WDMA = dv/formal/wdma/ev_wdma_props.sv dv/formal/wdma/ev_wdma_bind.sv
FORMAL_BIND = $(FORMAL_BIND_ROUTE) $(FORMAL_BIND_WDMA)

.PHONY: formal formal-bank-map

# One SymbiYosys task: sby file, task, work folder and wall-clock limit in seconds. It must
# end in PASS within the limit; a failure, an unknown result or a time-out fails the target.
define formal_task
	@mkdir -p $(3)
	@log=$(3)/$(2).log; \
	timeout $(4) $(SBY) -f -d $(3)/$(2) $(1) $(2) > $$log 2>&1; \
	if grep -q 'DONE (PASS, rc=0)' $$log; then \
		echo "$(notdir $(3)) $(2): PASS in $$(sed -n 's/.*Elapsed clock time.*(\([0-9]*\))$$/\1/p' $$log | head -1) s"; \
	else \
		grep -E 'summary|DONE|ERROR|Error' $$log | tail -20; \
		echo "$(notdir $(3)) $(2): FAIL (limit $(4) s, log $$log)"; exit 1; \
	fi
endef

# Recipe-time expansion, because fragments included later still append to FORMAL_TARGETS
formal:
	@$(MAKE) --no-print-directory $(FORMAL_TARGETS)
	@echo "make formal: $(words $(FORMAL_TARGETS)) proof groups passed"

# The proofs that CI runs: every task that closed in a few minutes on a loaded machine.
# The ring tasks that took longer (record_owner, dispatch_entry, abort_forward,
# fetch_single, abort_held, ack_clean, ack_expected, fetch_stable, dispatch_enabled,
# fetch_enabled), the ring BMC tasks and the ev_wdma cover stay in make formal only,
# because each can run into its 900 s limit while the tests share the cores.
# abort_owner closed in 60 s once and ran past 900 s in a make ci, so it stays out too.
FORMAL_CI_RING = record_order record_single dispatch_single dispatch_slot record_slot \
	record_due end_taken job_stable cpl_stable
FORMAL_CI_TARGETS = formal-bank-map formal-route formal-wdma-bmc \
	$(addprefix formal-ring-pdr_q2_r2_,$(FORMAL_CI_RING)) formal-ring-cover_q2_r4

.PHONY: formal-ci
formal-ci:
	@$(MAKE) --no-print-directory $(FORMAL_CI_TARGETS)
	@echo "make formal-ci: $(words $(FORMAL_CI_TARGETS)) proof targets passed"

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
