# ev_fix: unit lint and elaboration, and the unit testbench in each configuration

FIX_DIR = $(BUILD)/fix
FIX_F = rtl/fix/ev_fix.f
FIX_RTL = $(shell sed -n 's/^\([^+#].*\.sv\)$$/\1/p' $(FIX_F))
FIX_TB_SRC = $(wildcard dv/unit/fix/*.sv)
FIX_MODEL_SRC = $(wildcard dv/model/*.sv dv/model/*.svh)
FIX_TIMEOUT = 600

# Configurations: m, lanes, lg_n_max
FIX_CFG_m16_l4 = 16 4 12
FIX_CFG_m16_l8 = 16 8 12
FIX_CFG_m16_l16 = 16 16 12
FIX_CFG_m16_l32 = 16 32 12
FIX_CFG_m8_l4 = 8 4 7
FIX_CFG_m8_l8 = 8 8 7
FIX_CFG_m8_l16 = 8 16 7
FIX_CFG_m8_l32 = 8 32 7

FIX_TESTS = smoke shapes random reset
FIX_TEST_CFGS = m16_l16 m16_l4 m8_l32
FIX_SWEEP_CFGS = m16_l4 m16_l8 m16_l16 m16_l32 m8_l4 m8_l8 m8_l16 m8_l32

.PHONY: lint-fix elab-fix fix-unit sweep-fix $(addprefix test-fix-,$(FIX_SWEEP_CFGS))
LINT_TARGETS += lint-fix
ELAB_TARGETS += elab-fix
TEST_TARGETS += fix-unit

lint-fix: $(FIX_F) $(FIX_RTL) dv/unit/fix/ev_fix_lint_top.sv dv/unit/fix/fix_lint.vlt
	@for cfg in "16 16 12" "16 4 8" "8 32 7" "16 32 12"; do set -- $$cfg; \
		$(VERILATOR) --lint-only -Wall -f $(FIX_F) dv/unit/fix/fix_lint.vlt \
			dv/unit/fix/ev_fix_lint_top.sv --top-module ev_fix_lint_top \
			-GSymWidth=$$1 -GLanes=$$2 -GLgNMax=$$3 || exit 1; \
		slang -q $$(sed 's/^+incdir+/-I /' $(FIX_F)) dv/unit/fix/ev_fix_lint_top.sv \
			--top ev_fix_lint_top -G SymWidth=$$1 -G Lanes=$$2 -G LgNMax=$$3 || exit 1; \
	done
	@echo "lint-fix: PASS"

# The unit is not in ev_top yet, so its default build is elaborated alone
elab-fix: $(FIX_F) $(FIX_RTL) dv/unit/fix/ev_fix_lint_top.sv
	syn/elab.sh ev_fix_lint_top $(BUILD)/elab -f $(FIX_F) dv/unit/fix/ev_fix_lint_top.sv

fix-unit: $(addprefix test-fix-,$(FIX_TEST_CFGS))

sweep-fix: $(addprefix test-fix-,$(FIX_SWEEP_CFGS))

$(FIX_DIR)/%/tb_ev_fix: $(FIX_F) $(FIX_RTL) $(FIX_TB_SRC) $(FIX_MODEL_SRC)
	@test -n "$(FIX_CFG_$*)" || { echo "fix: no configuration $*"; exit 1; }
	@mkdir -p $(FIX_DIR)/$*
	$(VERILATOR_SIM) --output-split-cfuncs 400 --top-module tb_ev_fix -Idv/model --Mdir $(FIX_DIR)/$*/obj \
		-GSymWidth=$(word 1,$(FIX_CFG_$*)) -GLanes=$(word 2,$(FIX_CFG_$*)) \
		-GLgNMax=$(word 3,$(FIX_CFG_$*)) \
		-o $(abspath $@) -f $(FIX_F) dv/model/ev_model_pkg.sv dv/unit/fix/tb_ev_fix.sv \
		> $(FIX_DIR)/$*/build.log 2>&1 || { tail -40 $(FIX_DIR)/$*/build.log; exit 1; }

# Every test prints its own PASS line; a crash, a time-out or a missing line fails
$(addprefix test-fix-,$(FIX_SWEEP_CFGS)): test-fix-%: $(FIX_DIR)/%/tb_ev_fix
	@failed=0; for test in $(FIX_TESTS); do \
		log=$(FIX_DIR)/$*/$$test.log; \
		timeout $(FIX_TIMEOUT) $< $(SIM_RUN_FLAGS) +test=$$test > $$log 2>&1; status=$$?; \
		grep -E '^(PASS|FAIL|ERROR)|Assertion|%Error' $$log | head -12 | sed 's/^/$*: /'; \
		if [ $$status -ne 0 ] || ! grep -q "^PASS tb_ev_fix $$test:" $$log; then \
			echo "test-fix-$*: $$test FAIL (exit $$status)"; failed=1; fi; \
	done; test $$failed -eq 0
