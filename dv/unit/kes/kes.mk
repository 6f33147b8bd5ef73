# ev_kes: unit lint and elaboration, and the unit testbench in each configuration

KES_DIR = $(BUILD)/kes
KES_F = rtl/kes/ev_kes.f
KES_RTL = $(shell sed -n 's/^\([^+#].*\.sv\)$$/\1/p' $(KES_F))
# The testbench runs the solver against the design's ev_xform and ev_twid
KES_TB_UNITS = rtl/common/ev_fifo.sv rtl/xform/ev_xform_pkg.sv rtl/xform/ev_xform_lane.sv \
	rtl/xform/ev_xform_agen.sv rtl/xform/ev_xform_ctrl.sv rtl/xform/ev_xform_transpose.sv \
	rtl/xform/ev_xform.sv rtl/twid/ev_twid_table_pkg.sv rtl/twid/ev_twid.sv
KES_TB_SRC = dv/unit/kes/tb_kes_fwd.sv dv/unit/kes/tb_ev_kes.sv
KES_MODEL_SRC = $(wildcard dv/model/*.sv dv/model/*.svh)
KES_TIMEOUT = 600

# Configurations: m, lanes, lg_n_max
KES_CFG_m16_l16 = 16 16 12
KES_CFG_m16_l4 = 16 4 12
KES_CFG_m16_l8 = 16 8 12
KES_CFG_m16_l32 = 16 32 12
KES_CFG_m8_l16 = 8 16 7
KES_CFG_m8_l4 = 8 4 7
KES_TESTS_m16_l16 = smoke sizes gaps verify reset stop perf
KES_TESTS_m16_l4 = smoke sizes gaps verify stop perf
KES_TESTS_DEFAULT = smoke sizes gaps verify
KES_CFGS = m16_l16 m16_l4 m16_l8 m16_l32 m8_l16 m8_l4

.PHONY: lint-kes elab-kes kes-unit kes-sweep $(addprefix kes-unit-,$(KES_CFGS))
LINT_TARGETS += lint-kes
ELAB_TARGETS += elab-kes
TEST_TARGETS += kes-unit

# Lint of the unit alone at the default, layout, m = 8 and widest builds
lint-kes: $(KES_F) $(KES_RTL) dv/unit/kes/ev_kes_lint_top.sv dv/unit/kes/kes_lint.vlt
	@for cfg in "16 16 12" "16 4 8" "8 32 7" "16 32 12" "8 4 7" "16 8 12"; do set -- $$cfg; \
		$(VERILATOR) --lint-only -Wall -f $(KES_F) dv/unit/kes/kes_lint.vlt \
			dv/unit/kes/ev_kes_lint_top.sv --top-module ev_kes_lint_top \
			-GSymWidth=$$1 -GLanes=$$2 -GLgNMax=$$3 || exit 1; \
		slang -q $$(sed 's/^+incdir+/-I /' $(KES_F)) dv/unit/kes/ev_kes_lint_top.sv \
			--top ev_kes_lint_top -G SymWidth=$$1 -G Lanes=$$2 -G LgNMax=$$3 || exit 1; \
	done
	@echo "lint-kes: PASS"

elab-kes: $(KES_F) $(KES_RTL) dv/unit/kes/ev_kes_lint_top.sv
	syn/elab.sh ev_kes_lint_top $(BUILD)/elab-kes -f $(KES_F) dv/unit/kes/ev_kes_lint_top.sv

kes-unit: kes-unit-m16_l16

kes-sweep: $(addprefix kes-unit-,$(KES_CFGS))

$(KES_DIR)/%/tb_ev_kes: $(KES_F) $(KES_RTL) $(KES_TB_UNITS) $(KES_TB_SRC) $(KES_MODEL_SRC)
	@test -n "$(KES_CFG_$*)" || { echo "kes: no configuration $*"; exit 1; }
	@mkdir -p $(KES_DIR)/$*
	$(VERILATOR_SIM) --output-split-cfuncs 400 --top-module tb_ev_kes -Idv/model -Idv/unit/kes \
		--Mdir $(KES_DIR)/$*/obj -GSymWidth=$(word 1,$(KES_CFG_$*)) \
		-GLanes=$(word 2,$(KES_CFG_$*)) -GLgNMax=$(word 3,$(KES_CFG_$*)) \
		-o $(abspath $@) -f $(KES_F) $(KES_TB_UNITS) dv/model/ev_model_pkg.sv \
		$(KES_TB_SRC) > $(KES_DIR)/$*/build.log 2>&1 || { tail -40 $(KES_DIR)/$*/build.log; exit 1; }

# Every test prints its own PASS line; a crash, a time-out or a missing line fails
$(addprefix kes-unit-,$(KES_CFGS)): kes-unit-%: $(KES_DIR)/%/tb_ev_kes
	@failed=0; for test in $(or $(KES_TESTS_$*),$(KES_TESTS_DEFAULT)); do \
		log=$(KES_DIR)/$*/$$test.log; \
		timeout $(KES_TIMEOUT) $< $(SIM_RUN_FLAGS) +test=$$test > $$log 2>&1; status=$$?; \
		grep -E '^(PASS|FAIL|ERROR|tb_ev_kes)|^perf:|Assertion|%Error' $$log | head -12 | sed 's/^/$*: /'; \
		if [ $$status -ne 0 ] || ! grep -q "^PASS tb_ev_kes $$test:" $$log; then \
			echo "kes-unit-$*: $$test FAIL (exit $$status)"; failed=1; fi; \
	done; test $$failed -eq 0
