# ev_loc: unit lint and elaboration, and the unit testbench in each configuration

LOC_DIR = $(BUILD)/loc
LOC_F = rtl/loc/ev_loc.f
LOC_RTL = $(shell sed -n 's/^\([^+#].*\.sv\)$$/\1/p' $(LOC_F))
# The testbench runs ev_loc against the design's ev_xform (its own file list) and ev_twid
LOC_UNITS = $(filter-out $(LOC_RTL),$(shell sed -n 's/^\([^+#].*\.sv\)$$/\1/p' rtl/xform/ev_xform.f)) \
	rtl/twid/ev_twid.sv
LOC_TB_SRC = $(wildcard dv/unit/loc/*.sv)
LOC_MODEL_SRC = $(wildcard dv/model/*.sv dv/model/*.svh)
LOC_TIMEOUT = 600

# Configurations: m, lanes, lg_n_max
LOC_CFG_m16_l16 = 16 16 12
LOC_CFG_m16_l4 = 16 4 12
LOC_CFG_m16_l8 = 16 8 12
LOC_CFG_m16_l32 = 16 32 12
LOC_CFG_m8_l4 = 8 4 7
LOC_CFG_m8_l8 = 8 8 7
LOC_CFG_m8_l16 = 8 16 7
LOC_CFG_m8_l32 = 8 32 6

# The (4096, 2048) locator needs lg_n_max = 12
LOC_TESTS_BIG = build big roots delta reset random
LOC_TESTS_SMALL = build roots delta reset random
LOC_UNIT_CFGS = m16_l16
LOC_SWEEP_CFGS = m16_l16 m16_l4 m16_l8 m16_l32 m8_l4 m8_l8 m8_l16 m8_l32

.PHONY: loc-unit loc-lint loc-elab loc-sweep $(addprefix loc-unit-,$(LOC_SWEEP_CFGS))
LINT_TARGETS += loc-lint
ELAB_TARGETS += loc-elab
TEST_TARGETS += loc-unit

loc-unit: $(addprefix loc-unit-,$(LOC_UNIT_CFGS))

loc-sweep: $(addprefix loc-unit-,$(LOC_SWEEP_CFGS))

# Lint of the unit alone at the default, layout, narrowest and widest builds
loc-lint: $(LOC_F) $(LOC_RTL) dv/unit/loc/ev_loc_lint_top.sv dv/unit/loc/loc_lint.vlt
	@for cfg in "16 16 12" "16 4 8" "8 32 7" "16 32 12" "8 4 6" "16 4 12"; do set -- $$cfg; \
		$(VERILATOR) --lint-only -Wall -f $(LOC_F) dv/unit/loc/loc_lint.vlt \
			dv/unit/loc/ev_loc_lint_top.sv --top-module ev_loc_lint_top \
			-GSymWidth=$$1 -GLanes=$$2 -GLgNMax=$$3 || exit 1; \
		slang -q $$(sed 's/^+incdir+/-I /' $(LOC_F)) dv/unit/loc/ev_loc_lint_top.sv \
			--top ev_loc_lint_top -G SymWidth=$$1 -G Lanes=$$2 -G LgNMax=$$3 || exit 1; \
	done
	@echo "loc-lint: PASS"

# Structural elaboration with Yosys at the default and the layout builds
loc-elab: $(LOC_F) $(LOC_RTL) dv/unit/loc/ev_loc_lint_top.sv
	syn/elab.sh ev_loc_lint_top $(LOC_DIR)/elab_m16_l16 -f $(LOC_F) dv/unit/loc/ev_loc_lint_top.sv
	syn/elab.sh ev_loc_lint_top $(LOC_DIR)/elab_m16_l4 -f $(LOC_F) dv/unit/loc/ev_loc_lint_top.sv \
		-G Lanes=4 -G LgNMax=8

$(LOC_DIR)/%/tb_ev_loc: $(LOC_F) $(LOC_RTL) $(LOC_UNITS) $(LOC_TB_SRC) $(LOC_MODEL_SRC)
	@test -n "$(LOC_CFG_$*)" || { echo "loc: no configuration $*"; exit 1; }
	@mkdir -p $(LOC_DIR)/$*
	$(VERILATOR_SIM) --output-split-cfuncs 400 --top-module tb_ev_loc -Idv/model \
		--Mdir $(LOC_DIR)/$*/obj \
		-GSymWidth=$(word 1,$(LOC_CFG_$*)) -GLanes=$(word 2,$(LOC_CFG_$*)) \
		-GLgNMax=$(word 3,$(LOC_CFG_$*)) \
		-o $(abspath $@) -f $(LOC_F) $(LOC_UNITS) dv/model/ev_model_pkg.sv dv/unit/loc/tb_ev_loc.sv \
		> $(LOC_DIR)/$*/compile.log 2>&1 || { tail -40 $(LOC_DIR)/$*/compile.log; exit 1; }

# Every test prints its own PASS line; a crash, a time-out or a missing line fails
$(addprefix loc-unit-,$(LOC_SWEEP_CFGS)): loc-unit-%: $(LOC_DIR)/%/tb_ev_loc
	@failed=0; \
	if [ "$(word 3,$(LOC_CFG_$*))" = 12 ]; then tests="$(LOC_TESTS_BIG)"; else tests="$(LOC_TESTS_SMALL)"; fi; \
	for test in $$tests; do \
		log=$(LOC_DIR)/$*/$$test.log; \
		timeout $(LOC_TIMEOUT) $< $(SIM_RUN_FLAGS) +test=$$test > $$log 2>&1; status=$$?; \
		grep -E '^(PASS|FAIL|ERROR)|^perf:|Assertion|%Error' $$log | head -20 | sed 's/^/$*: /'; \
		if [ $$status -ne 0 ] || ! grep -q "^PASS tb_ev_loc $$test:" $$log; then \
			echo "loc-unit-$*: $$test FAIL (exit $$status)"; failed=1; fi; \
	done; test $$failed -eq 0
