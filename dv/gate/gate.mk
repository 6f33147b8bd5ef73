# Gate-level checks of the synthesized netlist (outside CI): one ENCODE and one RECOVER
# top-level test in Verilator, and the reset check from X in Icarus with its self-test.
# GATE_BUILD=top takes the netlist of make synth (the default build) and
# GATE_BUILD=layout the netlist of make synth-layout (4 lanes, n up to 256).

GATE_BUILD ?= top
GATE_DIR = $(abspath $(BUILD))/gate/$(GATE_BUILD)

GATE_NETLIST_top = $(abspath $(BUILD))/syn/top/results/asap7/ev_top/base/1_2_yosys.v
GATE_NETLIST_layout = $(abspath $(BUILD))/syn/layout/results/asap7/ev_top_layout/base/1_2_yosys.v
GATE_TOP_top = ev_top
GATE_TOP_layout = ev_top_layout
# The layout build is the sweep point m = 16, 4 lanes, lg N 8 of the testbench
GATE_DEFINES_layout = -DEV_GATE_LAYOUT -DEV_SWEEP_M=16 -DEV_SWEEP_LANES=4 -DEV_SWEEP_LG_N=8
GATE_NETLIST ?= $(GATE_NETLIST_$(GATE_BUILD))

# Cell functions come from the libraries the netlist was mapped to, and the clock gate
# and the macros from the project's own models. The netlist is flattened with its top
# renamed to ev_top_gate, which the stand-in for ev_top instantiates.
GATE_LIBS = $(addprefix $(SYN_LIB_DIR)/asap7sc7p5t_,AO_RVT_SS_nldm_211120.lib.gz \
	INVBUF_RVT_SS_nldm_220122.lib.gz OA_RVT_SS_nldm_211120.lib.gz \
	SIMPLE_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib)
GATE_MODELS = $(abspath $(shell sed -e 's#//.*##' rtl/common/asap7/ev_asap7_sim.f))
GATE_FLAT = $(GATE_DIR)/ev_top_gate.v

# The testbench probes no internal net of the netlist
GATE_TB_FLAGS = --timescale 1ns/1ps -Idv/tb -Idv/model -Werror-USERFATAL -fno-dfg-push-down-sels \
	-DEV_TB_NO_PROBES $(GATE_DEFINES_$(GATE_BUILD))
GATE_TB_SRC = rtl/pkg/ev_pkg.sv $(GATE_MODELS) $(GATE_FLAT) dv/gate/ev_top_gate_wrap.sv \
	$(TB_MODEL_SRC) $(TB_IF_SRC) dv/tb/ev_tb_pkg.sv $(TB_SWEEP_PKG) dv/tb/tb_top.sv
GATE_BUILD_JOBS ?= 3

GATE_TESTS = half_rate recover_random
GATE_ARGS_recover_random = +jobs=2
GATE_TIMEOUT = 7200

.PHONY: gate gate-tools gate-reset gate-reset-selftest synth-layout $(addprefix gate-test-,$(GATE_TESTS))

gate: gate-reset gate-reset-selftest $(addprefix gate-test-,$(GATE_TESTS))

gate-tools:
	@for tool in yosys $(VERILATOR) iverilog vvp; do \
		command -v $$tool >/dev/null || { echo "gate: $$tool not found"; exit 1; }; \
	done
	@test -n "$(FLOW_HOME)" -a -f "$(SYN_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib" || \
		{ echo "gate: FLOW_HOME does not point to the OpenROAD flow scripts"; exit 1; }

# Synthesis of the layout build alone, for a netlist when the full-size one is too large
SYN_LAYOUT_ARGS = WORK_HOME=$(SYN_BUILD)/layout

synth-layout: syn-tools
	$(ORFS_MAKE) $(SYN_LAYOUT_ARGS) synth

$(GATE_NETLIST):
	@echo "gate: no netlist at $@ (make synth, or make synth-layout for GATE_BUILD=layout)"
	@exit 1

# The flow's netlist carries no initial value (it sets undefined bits to zero and
# drops init attributes), and the check below keeps it that way
$(GATE_FLAT): $(GATE_NETLIST) dv/gate/gate_netlist.tcl | gate-tools
	@mkdir -p $(GATE_DIR)
	rm -f $@
	! grep -qE '^\s*initial\b' $<
	EV_GATE_LIBS="$(GATE_LIBS)" EV_GATE_MODELS="$(GATE_MODELS)" EV_GATE_NETLIST=$< \
		EV_GATE_TOP=$(GATE_TOP_$(GATE_BUILD)) EV_GATE_OUT=$@ \
		nice -n 5 yosys -q -l $(GATE_DIR)/netlist.log -c dv/gate/gate_netlist.tcl >/dev/null \
		|| { rm -f $@; grep -E 'ERROR|Warning' $(GATE_DIR)/netlist.log | head -20; exit 1; }
	grep -q '^module ev_top_gate(' $@

# Grouped like the engine builds, since every generated file reads the whole design's
# header. Coverage of a netlist means nothing, and its runs must not add to the figures
# of make coverage, so the build and the runs go without it.
$(GATE_DIR)/sim/tb_top: SIM_GROUPS = --output-groups $(GATE_BUILD_JOBS)
$(GATE_DIR)/sim/tb_top: COV_BUILD_FLAGS =
$(addprefix gate-test-,$(GATE_TESTS)): COV_RUN_FLAGS =
$(GATE_DIR)/sim/tb_top: $(GATE_FLAT) dv/gate/ev_top_gate_wrap.sv $(TB_PKG_SRC) $(TB_IF_SRC) \
		$(TB_SWEEP_PKG) dv/tb/tb_top.sv
	@mkdir -p $(@D)
	$(VERILATOR_SIM) $(GATE_TB_FLAGS) --build-jobs $(GATE_BUILD_JOBS) \
		--verilate-jobs $(GATE_BUILD_JOBS) --top-module tb_top --Mdir $(@D)/obj -o $@ \
		$(GATE_TB_SRC) > $(@D)/build.log 2>&1 || { tail -40 $(@D)/build.log; exit 1; }

$(addprefix gate-test-,$(GATE_TESTS)): gate-test-%: $(GATE_DIR)/sim/tb_top
	@log=$(GATE_DIR)/$*.log; \
	timeout $(GATE_TIMEOUT) $< $(SIM_RUN_FLAGS) +test=$* $(GATE_ARGS_$*) > $$log 2>&1; status=$$?; \
	grep -E '^(PASS|FAIL|MEASURE)|%Error|%Fatal' $$log | head -20; \
	grep -E '^ERROR' $$log | head -10; \
	if [ $$status -ne 0 ] || ! grep -qE '^PASS $*( |$$)' $$log; then \
		echo "gate-test-$*: FAIL (exit $$status, log $$log)"; exit 1; fi; \
	echo "gate-test-$*: PASS on $(GATE_NETLIST)"

# Control bit positions for the Icarus check, which cannot read ev_pkg
$(GATE_DIR)/ev_gate_controls.svh: rtl/pkg/ev_pkg.sv dv/gate/ev_gate_controls.sv
	@mkdir -p $(GATE_DIR)/controls
	$(VERILATOR) --binary -Wno-fatal -Wno-lint -Wno-style -Irtl/pkg --top-module ev_gate_controls \
		--Mdir $(GATE_DIR)/controls -o ev_gate_controls rtl/pkg/ev_pkg.sv \
		dv/gate/ev_gate_controls.sv > $(GATE_DIR)/controls/build.log 2>&1 \
		|| { tail -20 $(GATE_DIR)/controls/build.log; exit 1; }
	$(GATE_DIR)/controls/ev_gate_controls | grep -E '^(//|`define)' > $@.tmp
	grep -q EV_GATE_CHECK_CONTROLS $@.tmp
	mv $@.tmp $@

# Icarus keeps every net and flop at X until it is driven, unlike Verilator. It takes the
# flow's netlist unchanged, with the platform's cell models read where the flow installed
# them. The platform's clock gate replaces the project's model, which has the same name.
GATE_CELL_MODELS = $(addprefix $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_,\
	AO_RVT_TT_201020.v INVBUF_RVT_TT_201020.v OA_RVT_TT_201020.v SIMPLE_RVT_TT_201020.v \
	SEQ_RVT_TT_220101.v)
GATE_MACRO_MODELS = $(filter-out %/ICGx1_ASAP7_75t_R.sv,$(GATE_MODELS))
GATE_RESET = EV_GATE_MACROS="$(GATE_MACRO_MODELS)" EV_GATE_CELLS="$(GATE_CELL_MODELS)" \
	EV_GATE_TIMEOUT=$(GATE_TIMEOUT) dv/gate/gate_reset.sh

gate-reset: $(GATE_NETLIST) $(GATE_DIR)/ev_gate_controls.svh dv/gate/tb_gate_reset.sv | gate-tools
	$(GATE_RESET) $(GATE_NETLIST) $(GATE_TOP_$(GATE_BUILD)) $(GATE_DIR)/reset $(GATE_DIR)

# Self-test of the reset check: a copy of the netlist whose flop behind one control output
# has lost its reset must fail it, with that output reported
GATE_PLANT_CONTROL ?= m_axi_req_o.aw_valid

gate-reset-selftest: $(GATE_NETLIST) $(GATE_DIR)/ev_gate_controls.svh dv/gate/tb_gate_reset.sv \
		| gate-tools
	@rm -rf $(GATE_DIR)/selftest
	@mkdir -p $(GATE_DIR)/selftest
	@bit=$$(grep -oE '"$(GATE_PLANT_CONTROL)", [a-z_]+\[[0-9]+\]' $(GATE_DIR)/ev_gate_controls.svh \
		| sed -e 's/.*, //'); \
	test -n "$$bit" || { echo "gate-reset-selftest: no control $(GATE_PLANT_CONTROL)"; exit 1; }; \
	$(PYTHON) dv/gate/gate_plant.py $(GATE_NETLIST) "$$bit" $(GATE_DIR)/selftest/planted.v || exit 1; \
	$(GATE_RESET) $(GATE_DIR)/selftest/planted.v $(GATE_TOP_$(GATE_BUILD)) $(GATE_DIR)/selftest \
		$(GATE_DIR) > $(GATE_DIR)/selftest/check.log 2>&1; \
	cat $(GATE_DIR)/selftest/check.log; \
	if ! grep -q '^FAIL gate_reset' $(GATE_DIR)/selftest/reset.log 2>/dev/null \
		|| ! grep -qE '^ERROR .*: $(GATE_PLANT_CONTROL) is' $(GATE_DIR)/selftest/reset.log; then \
		echo "gate-reset-selftest: FAIL (the planted fault was not reported)"; exit 1; fi; \
	echo "gate-reset-selftest: PASS (gate-reset fails on the planted $(GATE_PLANT_CONTROL))"
