# Ring ordering and job accounting of ev_csr: SymbiYosys proofs, and the same checks as SVA in Verilator

SBY ?= sby

RING_DIR = $(BUILD)/formal/ring
RING_SRC = dv/formal/ring
RING_SBY = $(RING_SRC)/ring.sby
RING_HARNESS = $(addprefix $(RING_SRC)/,ev_ring_pkg.sv ev_ring_host.sv ev_ring_seq_model.sv \
	ev_ring_fetch_model.sv ev_ring_cpl_model.sv ev_ring_harness.sv)
RING_CSR_FILELIST = rtl/csr/ev_csr.f
RING_CSR_RTL = rtl/pkg/ev_pkg.sv $(shell sed -e 's/\#.*//' $(RING_CSR_FILELIST) 2>/dev/null)

# Proof tasks of ring.sby: one unbounded proof per property and size, then the bounded
# checks of every property and the covers
RING_PDR_PROPS = record_order record_single dispatch_entry dispatch_single record_owner record_due end_taken \
	fetch_single dispatch_slot record_slot dispatch_enabled fetch_enabled ack_clean ack_expected \
	abort_forward abort_owner abort_held fetch_stable job_stable cpl_stable
RING_PDR_SIZES = q2_r2
RING_PDR_TASKS = $(foreach size,$(RING_PDR_SIZES),$(addprefix pdr_$(size)_,$(RING_PDR_PROPS)))
RING_BMC_TASKS = bmc_q2_r2 bmc_q3_r2 bmc_q2_r4
RING_COVER_TASKS = cover_q2_r2 cover_q2_r4
# The host may also write Q_TAIL back to the head in these
RING_REWIND_TASKS = pdr_q1_r2_dispatch_queued pdr_q2_r2_dispatch_queued bmc_q2_r2_rewind \
	cover_q2_r2_rewind
RING_TASKS = $(RING_PDR_TASKS) $(RING_BMC_TASKS) $(RING_COVER_TASKS) $(RING_REWIND_TASKS)

# formal-ci runs bmc_q2_r4 to 36 cycles, the depth at which cover_q2_r4 reaches a job
# beside a record, and the rewind BMC to 28 cycles. It leaves out the unbounded
# dispatch_queued for two queues, which took 313 s of process time against the two
# minutes or so that one more task may add to formal-ci.
RING_CI_SKIP = pdr_q2_r2_dispatch_queued
RING_CI_TASKS = $(filter-out $(RING_CI_SKIP),$(patsubst bmc_q2_r4,bmc_q2_r4_ci,\
	$(patsubst bmc_q2_r2_rewind,bmc_q2_r2_rewind_ci,$(RING_TASKS))))
RING_TASK_RUNS = $(addprefix formal-ring-,$(RING_TASKS) bmc_q2_r4_ci bmc_q2_r2_rewind_ci \
	quick_q2_r2 quick_q2_r2_reset1)
# CPU-time limit of each task, as in formal_task
# Process time grows with the load: record_order took 180 s on one loaded run and 833 s
# inside a make ci on eight cores, so the limit leaves room for that
RING_TASK_TIMEOUT = 1800
# The two deepest BMC tasks spend most of their time in their last steps: bmc_q2_r4 waited
# over a minute on its solver at step 38 of 40, so they get twice the limit again
RING_TASK_TIMEOUT_bmc_q2_r2 = 3600
RING_TASK_TIMEOUT_bmc_q2_r4 = 3600

# Simulation builds: name, then active queues, lg ring size and lg completion ring size
RING_SIMS = q2_r2_c2 q3_r4_c4 q3_r4_c2
RING_SIM_PARAMS_q2_r2_c2 = -GNumActive=2 -GLgRing=1 -GLgCq=1
RING_SIM_PARAMS_q3_r4_c4 = -GNumActive=3 -GLgRing=2 -GLgCq=2
RING_SIM_PARAMS_q3_r4_c2 = -GNumActive=3 -GLgRing=2 -GLgCq=1
RING_SIM_CYCLES = 1000000
RING_SIM_TIMEOUT = 300
RING_SIM_RUNS = $(addprefix ring-sva-,$(RING_SIMS))

FORMAL_TARGETS += formal-ring
FORMAL_CI_TARGETS += formal-ring-ci
TEST_TARGETS += ring-sva formal-ring-quick

.PHONY: formal-ring formal-ring-ci formal-ring-quick ring-sva $(RING_TASK_RUNS) $(RING_SIM_RUNS)

formal-ring: $(addprefix formal-ring-,$(RING_TASKS))
	@echo "formal-ring: all $(words $(RING_TASKS)) tasks passed"

formal-ring-ci: $(addprefix formal-ring-,$(RING_CI_TASKS))
	@echo "formal-ring-ci: all $(words $(RING_CI_TASKS)) tasks passed"

formal-ring-quick: formal-ring-quick_q2_r2 formal-ring-quick_q2_r2_reset1

# Each task must end in PASS; a failed, unknown or timed-out task fails its target
$(RING_TASK_RUNS): formal-ring-%: $(RING_SBY) $(RING_HARNESS) $(RING_CSR_RTL)
	$(call formal_task,$(RING_SBY),$*,$(RING_DIR),$(or $(RING_TASK_TIMEOUT_$*),$(RING_TASK_TIMEOUT)))

ring-sva: $(RING_SIM_RUNS)

$(RING_DIR)/sim_%/tb_ev_ring: $(RING_HARNESS) $(RING_SRC)/tb_ev_ring.sv $(RING_CSR_RTL)
	@mkdir -p $(@D)
	$(VERILATOR_SIM) --top-module tb_ev_ring $(RING_SIM_PARAMS_$*) --Mdir $(@D)/obj \
		-o $(abspath $@) rtl/pkg/ev_pkg.sv -f $(RING_CSR_FILELIST) $(RING_HARNESS) \
		$(RING_SRC)/tb_ev_ring.sv > $(@D)/build.log 2>&1 || { tail -40 $(@D)/build.log; exit 1; }

# The run must print its PASS line; an assertion, a crash or a time-out fails it
$(RING_SIM_RUNS): ring-sva-%: $(RING_DIR)/sim_%/tb_ev_ring
	@log=$(RING_DIR)/sim_$*/run.log; \
	timeout $(RING_SIM_TIMEOUT) $< $(SIM_RUN_FLAGS) +cycles=$(RING_SIM_CYCLES) > $$log 2>&1; \
	status=$$?; \
	grep -E '^(ring-sva|PASS|FAIL)|Assertion|%Error' $$log | head -20; \
	if [ $$status -ne 0 ] || ! grep -q '^PASS ring-sva' $$log; then \
		echo "ring-sva-$*: FAIL (exit $$status)"; exit 1; fi
