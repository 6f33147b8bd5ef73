# Whole-design lint and structural elaboration of each shipped build

TOP_FILELIST := rtl/ev_top.f
LAYOUT_TOP_FILES := syn/ev_top_layout.sv
LINT_WAIVERS := rtl/lint/verilator_waivers.vlt
# The push-down of selects is an optimization that takes half of Verilator's time on the
# whole engine and finds nothing for lint
LINT_TOP = $(VERILATOR) --lint-only -Wall -fno-dfg-push-down-sels $(LINT_WAIVERS)
# The ASAP7 build: RAM macros and clock-gate cells, with their simulation models
ASAP7_DEFINES := +define+EV_ASAP7_MACROS +define+EV_ASAP7_CELLS
ASAP7_MODELS := rtl/common/asap7/ev_asap7_sim.f

.PHONY: lint-top lint-top-layout lint-top-asap7 slang-top slang-top-layout elab-top elab-top-layout

lint-top:
	$(LINT_TOP) -f $(TOP_FILELIST) --top-module ev_top
	@echo "lint ev_top (verilator -Wall): PASS"

lint-top-layout:
	$(LINT_TOP) -f $(TOP_FILELIST) $(LAYOUT_TOP_FILES) \
		--top-module ev_top_layout
	@echo "lint ev_top_layout (verilator -Wall): PASS"

lint-top-asap7:
	$(LINT_TOP) $(ASAP7_DEFINES) -f $(TOP_FILELIST) -f $(ASAP7_MODELS) \
		$(LAYOUT_TOP_FILES) --top-module ev_top_layout
	slang -q -DEV_ASAP7_MACROS -DEV_ASAP7_CELLS -f $(TOP_FILELIST) -f $(ASAP7_MODELS) \
		$(LAYOUT_TOP_FILES) --top ev_top_layout
	@echo "lint ev_top_layout, ASAP7 cells and macros (verilator -Wall, slang): PASS"

slang-top:
	slang -q -f $(TOP_FILELIST) --top ev_top
	@echo "lint ev_top (slang): PASS"

slang-top-layout:
	slang -q -f $(TOP_FILELIST) $(LAYOUT_TOP_FILES) --top ev_top_layout
	@echo "lint ev_top_layout (slang): PASS"

elab-top:
	syn/elab.sh ev_top $(BUILD)/elab -f $(TOP_FILELIST)

elab-top-layout:
	syn/elab.sh ev_top_layout $(BUILD)/elab -f $(TOP_FILELIST) $(LAYOUT_TOP_FILES)

LINT_TARGETS += lint-top lint-top-layout lint-top-asap7 slang-top slang-top-layout
ELAB_TARGETS += elab-top elab-top-layout
