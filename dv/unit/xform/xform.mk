# ev_xform: unit lint, and the unit testbench in each configuration

XFORM_DIR = $(BUILD)/xform
XFORM_F = rtl/xform/ev_xform.f
XFORM_RTL = $(shell sed -n 's/^\([^+#].*\.sv\)$$/\1/p' $(XFORM_F))
# The testbench runs ev_xform against the scratchpad bank array and ev_twid of the design, and
# through ev_fix in the configurations with a fix latency
XFORM_UNITS = rtl/spad/ev_bank_array.sv rtl/twid/ev_twid_table_pkg.sv rtl/twid/ev_twid.sv \
	rtl/fix/ev_fix.sv
XFORM_TB_SRC = $(wildcard dv/unit/xform/*.sv dv/unit/xform/*.svh)
XFORM_MODEL_SRC = $(wildcard dv/model/*.sv dv/model/*.svh)
XFORM_TIMEOUT = 600

# Configurations: m, lanes, lg_n_max, then read, twiddle and scale latencies, then the
# ev_fix latency on the scratchpad request path (0 for none)
XFORM_CFG_m16_l4 = 16 4 12 3 2 2 0
XFORM_CFG_m16_l8 = 16 8 12 3 2 2 0
XFORM_CFG_m16_l16 = 16 16 12 3 2 2 0
XFORM_CFG_m16_l32 = 16 32 12 3 2 2 0
XFORM_CFG_m8_l4 = 8 4 7 3 2 2 0
XFORM_CFG_m8_l8 = 8 8 7 3 2 2 0
XFORM_CFG_m8_l16 = 8 16 7 3 2 2 0
XFORM_CFG_m8_l32 = 8 32 7 3 2 2 0
XFORM_CFG_m16_l16_slow = 16 16 12 5 4 3 0
XFORM_CFG_m16_l8_fast = 16 8 12 1 1 1 0
XFORM_CFG_m8_l4_skew = 8 4 7 2 4 1 0
XFORM_CFG_m16_l4_fix = 16 4 12 3 2 2 4
XFORM_CFG_m16_l8_fix = 16 8 12 3 2 2 4
XFORM_CFG_m16_l16_fix = 16 16 12 3 2 2 4
XFORM_CFG_m16_l32_fix = 16 32 12 3 2 2 4
XFORM_CFG_m8_l4_fix = 8 4 7 3 2 2 4
XFORM_CFG_m8_l32_fix = 8 32 7 3 2 2 4
XFORM_CFG_m16_l8_fast_fix = 16 8 12 1 1 1 4
# Write-out runs: the run length in beats as an eighth field (1 when absent)
XFORM_CFG_m16_l16_runs8 = 16 16 12 3 2 2 0 8
XFORM_CFG_m16_l16_runs32 = 16 16 12 3 2 2 0 32
XFORM_CFG_m16_l16_fix_runs32 = 16 16 12 3 2 2 4 32
XFORM_CFG_m16_l4_runs8 = 16 4 12 3 2 2 0 8
XFORM_CFG_m16_l8_runs8 = 16 8 12 3 2 2 0 8
XFORM_CFG_m16_l32_fix_runs8 = 16 32 12 3 2 2 4 8
XFORM_CFG_m8_l4_runs8 = 8 4 7 3 2 2 0 8
XFORM_CFG_m8_l32_runs8 = 8 32 7 3 2 2 0 8
XFORM_CFG_m16_l16_runs64 = 16 16 12 3 2 2 0 64
XFORM_CFG_m16_l16_runs2 = 16 16 12 3 2 2 0 2

XFORM_TESTS = smoke sizes modes accum random reset perf runs
XFORM_TEST_CFGS = m16_l16 m16_l16_fix m16_l16_runs32 m16_l16_fix_runs32
XFORM_SWEEP_CFGS = m16_l4 m16_l8 m16_l16 m16_l32 m8_l4 m8_l8 m8_l16 m8_l32 \
	m16_l16_slow m16_l8_fast m8_l4_skew m16_l4_fix m16_l8_fix m16_l16_fix m16_l32_fix \
	m8_l4_fix m8_l32_fix m16_l8_fast_fix m16_l16_runs32 m16_l16_fix_runs32 m16_l16_runs8 m16_l4_runs8 \
	m16_l8_runs8 m16_l32_fix_runs8 m8_l4_runs8 m8_l32_runs8 m16_l16_runs64 m16_l16_runs2

.PHONY: lint-xform test-xform sweep-xform $(addprefix test-xform-,$(XFORM_SWEEP_CFGS))
LINT_TARGETS += lint-xform
TEST_TARGETS += test-xform

# Lint of the unit alone at the default, layout and widest builds, each with single beats and
# with write-out runs
lint-xform: $(XFORM_F) $(XFORM_RTL) dv/unit/xform/ev_xform_lint_top.sv dv/unit/xform/xform_lint.vlt
	@for cfg in "16 16 12 1" "16 4 8 1" "8 32 7 1" "16 32 12 1" "16 16 12 32" "16 4 8 8" \
			"8 32 7 8" "16 32 12 64"; do set -- $$cfg; \
		$(VERILATOR) --lint-only -Wall -f $(XFORM_F) dv/unit/xform/xform_lint.vlt \
			dv/unit/xform/ev_xform_lint_top.sv --top-module ev_xform_lint_top \
			-GSymWidth=$$1 -GLanes=$$2 -GLgNMax=$$3 -GRunBeats=$$4 || exit 1; \
		slang -q $$(sed 's/^+incdir+/-I /' $(XFORM_F)) dv/unit/xform/ev_xform_lint_top.sv \
			--top ev_xform_lint_top -G SymWidth=$$1 -G Lanes=$$2 -G LgNMax=$$3 -G RunBeats=$$4 || exit 1; \
	done
	@echo "lint-xform: PASS"

test-xform: $(addprefix test-xform-,$(XFORM_TEST_CFGS))

sweep-xform: $(addprefix test-xform-,$(XFORM_SWEEP_CFGS))

$(XFORM_DIR)/%/tb_ev_xform: $(XFORM_F) $(XFORM_RTL) $(XFORM_UNITS) $(XFORM_TB_SRC) $(XFORM_MODEL_SRC)
	@test -n "$(XFORM_CFG_$*)" || { echo "xform: no configuration $*"; exit 1; }
	@mkdir -p $(XFORM_DIR)/$*
	$(VERILATOR_SIM) --output-split-cfuncs 400 --top-module tb_ev_xform -Idv/model -Idv/unit/xform \
		--Mdir $(XFORM_DIR)/$*/obj \
		-GSymWidth=$(word 1,$(XFORM_CFG_$*)) -GLanes=$(word 2,$(XFORM_CFG_$*)) \
		-GLgNMax=$(word 3,$(XFORM_CFG_$*)) -GReadLatency=$(word 4,$(XFORM_CFG_$*)) \
		-GTwidLatency=$(word 5,$(XFORM_CFG_$*)) -GScaleLatency=$(word 6,$(XFORM_CFG_$*)) \
		-GFixLatency=$(word 7,$(XFORM_CFG_$*)) -GRunBeats=$(or $(word 8,$(XFORM_CFG_$*)),1) \
		-o $(abspath $@) -f $(XFORM_F) $(XFORM_UNITS) dv/model/ev_model_pkg.sv dv/unit/xform/tb_xf_pkg.sv \
		dv/unit/xform/tb_xf_array_if.sv dv/unit/xform/tb_ev_xform.sv \
		> $(XFORM_DIR)/$*/build.log 2>&1 || { tail -40 $(XFORM_DIR)/$*/build.log; exit 1; }

# Every test prints its own PASS line; a crash, a time-out or a missing line fails
$(addprefix test-xform-,$(XFORM_SWEEP_CFGS)): test-xform-%: $(XFORM_DIR)/%/tb_ev_xform
	@failed=0; for test in $(XFORM_TESTS); do \
		log=$(XFORM_DIR)/$*/$$test.log; \
		timeout $(XFORM_TIMEOUT) $< $(SIM_RUN_FLAGS) +test=$$test > $$log 2>&1; status=$$?; \
		grep -E '^(PASS|FAIL|ERROR)|^perf:|Assertion|%Error' $$log | head -12 | sed 's/^/$*: /'; \
		if [ $$status -ne 0 ] || ! grep -q "^PASS tb_ev_xform $$test:" $$log; then \
			echo "test-xform-$*: $$test FAIL (exit $$status)"; failed=1; fi; \
	done; test $$failed -eq 0
