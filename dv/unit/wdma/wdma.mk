# ev_wdma unit: lint of each build and the unit tests

WDMA_RTL = $(filter-out +%,$(shell cat rtl/wdma/ev_wdma.f))
WDMA_TB_SRC = dv/unit/rdma/ev_dma_tb_pkg.sv dv/tb/ev_tb_ctrl_if.sv dv/tb/ev_axi_if.sv \
	dv/unit/wdma/ev_wdma_unit_if.sv dv/unit/wdma/ev_wdma_tb_env_pkg.sv dv/unit/wdma/tb_ev_wdma.sv
WDMA_DEPS = rtl/wdma/ev_wdma.f $(WDMA_RTL) $(WDMA_TB_SRC) $(FORMAL_BIND_WDMA) $(wildcard dv/unit/wdma/*.svh) \
	dv/unit/rdma/ev_dma_job.svh dv/tb/ev_axi_mem.svh dv/tb/ev_tb_log.svh rtl/pkg/ev_typedef.svh
WDMA_BUILDS = m16 m8 layout runs runs64 m8runs64 layoutruns64
WDMA_TESTS = rows sources pages errors stop reset rate decode stop_burst write_fail long_rows halt
WDMA_TIMEOUT = 120

# DMA_DEFINE_<build> comes from the ev_rdma fragment. The runs build is m16 with ev_xform
# beats in groups of eight per row, as a write-out pass with a deep block buffer sends them.
DMA_DEFINE_runs = +define+EV_TB_XFORM_RUN_BEATS=8
# Runs of 64 beats, a whole 4 KiB at m = 16, so a run of an unaligned shard crosses a page
DMA_DEFINE_runs64 = +define+EV_TB_XFORM_RUN_BEATS=64
# Runs of 64 beats with the m8 and layout configurations too, whose run fields are
# narrower than those of m16
DMA_DEFINE_m8runs64 = +define+EV_TB_CFG_M8 +define+EV_TB_XFORM_RUN_BEATS=64
DMA_DEFINE_layoutruns64 = +define+EV_TB_CFG_LAYOUT +define+EV_TB_XFORM_RUN_BEATS=64
WDMA_RUNS = $(foreach b,$(WDMA_BUILDS),$(addprefix wdma-unit-$(b)-,$(WDMA_TESTS)))

.PHONY: wdma-unit lint-wdma $(WDMA_RUNS) $(addprefix lint-wdma-,$(WDMA_BUILDS))
TEST_TARGETS += wdma-unit
LINT_TARGETS += lint-wdma

wdma-unit: $(WDMA_RUNS)

$(BUILD)/unit-wdma-%/tb_ev_wdma: $(WDMA_DEPS)
	@mkdir -p $(BUILD)/unit-wdma-$*
	$(VERILATOR_SIM) $(DMA_DEFINE_$*) --top-module tb_ev_wdma -Irtl/pkg -Idv/tb -Idv/unit/rdma -Idv/unit/wdma \
		--Mdir $(BUILD)/unit-wdma-$*/obj -o $(abspath $@) $(WDMA_RTL) $(WDMA_TB_SRC) $(FORMAL_BIND_WDMA) \
		> $(BUILD)/unit-wdma-$*/build.log 2>&1 || { tail -40 $(BUILD)/unit-wdma-$*/build.log; exit 1; }

# Each run must print its own PASS line, and a crash, a time-out or a missing line fails
define WDMA_RUN_RULE
$(addprefix wdma-unit-$(1)-,$(WDMA_TESTS)): wdma-unit-$(1)-%: $(BUILD)/unit-wdma-$(1)/tb_ev_wdma
	@log=$(BUILD)/unit-wdma-$(1)/$$*.log; \
	timeout $(WDMA_TIMEOUT) $$< $(SIM_RUN_FLAGS) +TEST=$$* > $$$$log 2>&1; status=$$$$?; \
	grep -E '^(ERROR|RATE|tb_ev_wdma)|%Error|Assertion' $$$$log | sed 's/^/[$(1)] /'; \
	if [ $$$$status -ne 0 ] || ! grep -q ': PASS$$$$' $$$$log; then \
		echo "wdma-unit-$(1)-$$*: FAIL (exit $$$$status)"; exit 1; fi
endef
$(foreach b,$(WDMA_BUILDS),$(eval $(call WDMA_RUN_RULE,$(b))))

# Lint: Verilator -Wall and slang on the unit with the types of each build
lint-wdma: $(addprefix lint-wdma-,$(WDMA_BUILDS))

$(addprefix lint-wdma-,$(WDMA_BUILDS)): lint-wdma-%: $(WDMA_DEPS) dv/unit/wdma/ev_wdma_lint.sv \
		dv/unit/rdma/ev_dma_lint.vlt
	$(VERILATOR) --lint-only -Wall $(DMA_DEFINE_$*) --top-module ev_wdma_lint \
		dv/unit/rdma/ev_dma_lint.vlt -Irtl/pkg rtl/pkg/ev_pkg.sv dv/unit/rdma/ev_dma_tb_pkg.sv \
		$(filter-out rtl/pkg/ev_pkg.sv,$(WDMA_RTL)) dv/unit/wdma/ev_wdma_lint.sv
	slang --quiet $(subst +define+,-D,$(DMA_DEFINE_$*)) --top ev_wdma_lint -Irtl/pkg \
		rtl/pkg/ev_pkg.sv dv/unit/rdma/ev_dma_tb_pkg.sv \
		$(filter-out rtl/pkg/ev_pkg.sv,$(WDMA_RTL)) dv/unit/wdma/ev_wdma_lint.sv

# Every test of one build, for the mutant runs
.PHONY: $(addprefix wdma-unit-,$(WDMA_BUILDS))
$(foreach b,$(WDMA_BUILDS),$(eval wdma-unit-$(b): $(addprefix wdma-unit-$(b)-,$(WDMA_TESTS))))
