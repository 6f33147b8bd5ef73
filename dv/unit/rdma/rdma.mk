# ev_rdma unit: lint of each build and the unit tests

RDMA_RTL = $(filter-out +%,$(shell cat rtl/rdma/ev_rdma.f))
RDMA_TB_SRC = dv/unit/rdma/ev_dma_tb_pkg.sv dv/tb/ev_tb_ctrl_if.sv dv/tb/ev_axi_if.sv \
	dv/unit/rdma/ev_rdma_unit_if.sv dv/unit/rdma/ev_rdma_tb_env_pkg.sv \
	dv/unit/rdma/ev_rdma_ctx_check.sv dv/unit/rdma/tb_ev_rdma.sv
RDMA_DEPS = rtl/rdma/ev_rdma.f $(RDMA_RTL) $(RDMA_TB_SRC) $(wildcard dv/unit/rdma/*.svh) \
	dv/tb/ev_axi_mem.svh dv/tb/ev_tb_log.svh rtl/pkg/ev_typedef.svh
RDMA_BUILDS = m16 m8 layout
RDMA_TESTS = aligned unaligned random far pages errors stop reset rate decode zero_fill read_fail halt
RDMA_TIMEOUT = 120

# Build flavour to testbench define
DMA_DEFINE_m16 =
DMA_DEFINE_m8 = +define+EV_TB_CFG_M8
DMA_DEFINE_layout = +define+EV_TB_CFG_LAYOUT

RDMA_RUNS = $(foreach b,$(RDMA_BUILDS),$(addprefix rdma-unit-$(b)-,$(RDMA_TESTS)))

.PHONY: rdma-unit lint-rdma $(RDMA_RUNS) $(addprefix lint-rdma-,$(RDMA_BUILDS))
TEST_TARGETS += rdma-unit
LINT_TARGETS += lint-rdma

rdma-unit: $(RDMA_RUNS)

$(BUILD)/unit-rdma-%/tb_ev_rdma: $(RDMA_DEPS)
	@mkdir -p $(BUILD)/unit-rdma-$*
	$(VERILATOR_SIM) $(DMA_DEFINE_$*) --top-module tb_ev_rdma -Irtl/pkg -Idv/tb -Idv/unit/rdma \
		--Mdir $(BUILD)/unit-rdma-$*/obj -o $(abspath $@) $(RDMA_RTL) $(RDMA_TB_SRC) \
		> $(BUILD)/unit-rdma-$*/build.log 2>&1 || { tail -40 $(BUILD)/unit-rdma-$*/build.log; exit 1; }

# Each run must print its own PASS line, and a crash, a time-out or a missing line fails
define RDMA_RUN_RULE
$(addprefix rdma-unit-$(1)-,$(RDMA_TESTS)): rdma-unit-$(1)-%: $(BUILD)/unit-rdma-$(1)/tb_ev_rdma
	@log=$(BUILD)/unit-rdma-$(1)/$$*.log; \
	timeout $(RDMA_TIMEOUT) $$< $(SIM_RUN_FLAGS) +TEST=$$* > $$$$log 2>&1; status=$$$$?; \
	grep -E '^(ERROR|RATE|tb_ev_rdma)|%Error|Assertion' $$$$log | sed 's/^/[$(1)] /'; \
	if [ $$$$status -ne 0 ] || ! grep -q ': PASS$$$$' $$$$log; then \
		echo "rdma-unit-$(1)-$$*: FAIL (exit $$$$status)"; exit 1; fi
endef
$(foreach b,$(RDMA_BUILDS),$(eval $(call RDMA_RUN_RULE,$(b))))

# Lint: Verilator -Wall and slang on the unit with the types of each build
lint-rdma: $(addprefix lint-rdma-,$(RDMA_BUILDS))

$(addprefix lint-rdma-,$(RDMA_BUILDS)): lint-rdma-%: $(RDMA_DEPS) dv/unit/rdma/ev_rdma_lint.sv \
		dv/unit/rdma/ev_dma_lint.vlt
	$(VERILATOR) --lint-only -Wall $(DMA_DEFINE_$*) --top-module ev_rdma_lint \
		dv/unit/rdma/ev_dma_lint.vlt -Irtl/pkg rtl/pkg/ev_pkg.sv dv/unit/rdma/ev_dma_tb_pkg.sv \
		$(filter-out rtl/pkg/ev_pkg.sv,$(RDMA_RTL)) dv/unit/rdma/ev_rdma_lint.sv
	slang --quiet $(subst +define+,-D,$(DMA_DEFINE_$*)) --top ev_rdma_lint -Irtl/pkg \
		rtl/pkg/ev_pkg.sv dv/unit/rdma/ev_dma_tb_pkg.sv \
		$(filter-out rtl/pkg/ev_pkg.sv,$(RDMA_RTL)) dv/unit/rdma/ev_rdma_lint.sv

# Every test of one build, for the mutant runs
.PHONY: $(addprefix rdma-unit-,$(RDMA_BUILDS))
$(foreach b,$(RDMA_BUILDS),$(eval rdma-unit-$(b): $(addprefix rdma-unit-$(b)-,$(RDMA_TESTS))))
