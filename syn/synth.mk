# Synthesis, timing and layout on ASAP7 through the OpenROAD flow scripts (outside CI)

SYN_BUILD := $(abspath $(BUILD))/syn
SYN_THREADS ?= 4
SYN_CONFIG := $(abspath syn/config.mk)
SYN_TIMING := $(abspath syn/timing.tcl)
SYN_CHECK := syn/check_summary.sh

# Every flow step runs niced, with at most SYN_THREADS threads
ORFS_MAKE = nice -n 10 $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(SYN_CONFIG) NUM_CORES=$(SYN_THREADS) $(SYN_ORFS_ARGS)

.PHONY: synth pnr pnr-report syn-tools

syn-tools:
	@test -n "$(FLOW_HOME)" -a -f "$(FLOW_HOME)/Makefile" || \
		{ echo "syn: FLOW_HOME does not point to the OpenROAD flow scripts"; exit 1; }
	@for tool in yosys openroad; do \
		command -v $$tool >/dev/null || { echo "syn: $$tool not found"; exit 1; }; \
	done

# Full-size design, default configuration. Flattened, it did not get through Yosys in
# two hours, so the modules over SYNTH_MINIMUM_KEEP_SIZE gate equivalents are
# synthesized as modules of their own and only the rest is flattened.
SYN_TOP_HIER ?= SYNTH_HIERARCHICAL=1 SYNTH_MINIMUM_KEEP_SIZE=2000
SYN_TOP_ARGS = WORK_HOME=$(SYN_BUILD)/top DESIGN_NAME=ev_top \
	EV_FILELISTS=$(abspath rtl/ev_top.f) EV_EXTRA_FILES= $(SYN_TOP_HIER)

SYN_TOP_REPORTS = $(SYN_BUILD)/top/reports/asap7/ev_top/base
SYN_TOP_SUMMARY = $(SYN_TOP_REPORTS)/ev_summary_synth.txt
SYN_TOP_UNITS = $(SYN_TOP_REPORTS)/ev_units_synth.txt
SYN_UNIT_ROWS = u_csr u_rdma u_wdma u_spad u_twid u_xform u_seq u_loc u_kes u_fix u_pwr top between

# Reports left from an earlier run must never pass, so they go before every run
synth: syn-tools
	@test -f rtl/ev_top.f || { echo "synth: rtl/ev_top.f is missing"; exit 1; }
	rm -f $(SYN_TOP_SUMMARY) $(SYN_TOP_UNITS)
	$(ORFS_MAKE) $(SYN_TOP_ARGS) synth
	$(ORFS_MAKE) $(SYN_TOP_ARGS) RUN_SCRIPT=$(SYN_TIMING) RUN_LOG_NAME_STEM=ev_timing run
	$(ORFS_MAKE) $(SYN_TOP_ARGS) RUN_SCRIPT=$(abspath syn/units.tcl) RUN_LOG_NAME_STEM=ev_units run
	@cat $(SYN_TOP_UNITS)
	@for row in $(SYN_UNIT_ROWS); do \
		grep -q "^$$row " $(SYN_TOP_UNITS) || { echo "synth: no row $$row in $(SYN_TOP_UNITS)"; exit 1; }; \
	done
	$(SYN_CHECK) synth $(SYN_TOP_SUMMARY)

# Units alone, through the lint tops that give them the struct types of the default build
SYN_UNITS := xform spad seq rdma wdma csr twid pwr loc kes fix
SYN_UNIT_TOP_xform := ev_xform_lint_top
SYN_UNIT_TOP_spad := ev_spad_lint
SYN_UNIT_TOP_seq := ev_seq_lint_top
SYN_UNIT_TOP_rdma := ev_rdma_lint
SYN_UNIT_TOP_wdma := ev_wdma_lint
SYN_UNIT_TOP_csr := ev_csr
SYN_UNIT_TOP_twid := ev_twid_lint
SYN_UNIT_TOP_pwr := ev_pwr
SYN_UNIT_TOP_loc := ev_loc_lint_top
SYN_UNIT_TOP_kes := ev_kes_lint_top
SYN_UNIT_TOP_fix := ev_fix_lint_top
SYN_UNIT_EXTRA_xform := dv/unit/xform/ev_xform_lint_top.sv
SYN_UNIT_EXTRA_spad := dv/unit/spad/ev_spad_lint.sv
SYN_UNIT_EXTRA_seq := dv/unit/seq/ev_seq_lint_top.sv
SYN_UNIT_EXTRA_rdma := dv/unit/rdma/ev_dma_tb_pkg.sv dv/unit/rdma/ev_rdma_lint.sv
SYN_UNIT_EXTRA_wdma := dv/unit/rdma/ev_dma_tb_pkg.sv dv/unit/wdma/ev_wdma_lint.sv
SYN_UNIT_EXTRA_csr :=
SYN_UNIT_EXTRA_twid := dv/unit/twid/ev_twid_lint.sv
SYN_UNIT_EXTRA_pwr :=
SYN_UNIT_EXTRA_loc := dv/unit/loc/ev_loc_lint_top.sv
SYN_UNIT_EXTRA_kes := dv/unit/kes/ev_kes_lint_top.sv
SYN_UNIT_EXTRA_fix := dv/unit/fix/ev_fix_lint_top.sv

# Top parameters where the lint top's defaults differ from ev_top: write-out runs of 32
# beats, as the default build has
SYN_UNIT_PARAMS_xform := RunBeats 32
SYN_UNIT_PARAMS_wdma := XformRunBeats 32

# Units that ABC does not map in one piece in reasonable time are synthesized by modules,
# as make synth does
SYN_UNIT_HIER_rdma := $(SYN_TOP_HIER)
SYN_UNIT_HIER_loc := $(SYN_TOP_HIER)

syn_unit_summary = $(SYN_BUILD)/unit/reports/asap7/$(SYN_UNIT_TOP_$1)/base/ev_summary_synth.txt
syn_unit_args = WORK_HOME=$(SYN_BUILD)/unit DESIGN_NAME=$(SYN_UNIT_TOP_$1) \
	EV_FILELISTS="$(abspath rtl/common/ev_common.f rtl/$1/ev_$1.f)" \
	EV_EXTRA_FILES="$(abspath $(SYN_UNIT_EXTRA_$1))" VERILOG_TOP_PARAMS="$(SYN_UNIT_PARAMS_$1)" \
	$(SYN_UNIT_HIER_$1)

.PHONY: $(addprefix synth-unit-,$(SYN_UNITS))
$(addprefix synth-unit-,$(SYN_UNITS)): synth-unit-%: syn-tools
	@test -f rtl/$*/ev_$*.f || { echo "synth-unit-$*: rtl/$*/ev_$*.f is missing"; exit 1; }
	rm -f $(call syn_unit_summary,$*)
	$(ORFS_MAKE) $(call syn_unit_args,$*) synth
	$(ORFS_MAKE) $(call syn_unit_args,$*) RUN_SCRIPT=$(SYN_TIMING) RUN_LOG_NAME_STEM=ev_timing run
	$(SYN_CHECK) synth-unit-$* $(call syn_unit_summary,$*)

# Layout build, part by part. make -k takes every part through the flow past one that
# fails, and the table then fails on it.
PNR_REPORT := syn/pnr_report.sh

pnr: syn-tools
	-$(MAKE) --no-print-directory -k pnr-parts
	$(MAKE) --no-print-directory pnr-report

pnr-report:
	$(PNR_REPORT) $(PNR_PART_DIR) $(PNR_PART_NAMES)

# Layout partition. The layout build is laid out in parts of at most about 40,000 cells:
# each unit alone, and a unit over that limit as its largest submodule plus the rest.
# ev_pwr and the clock gates stay with the top-level logic.
# syn/partition.tcl cuts a part out of ev_top_layout with the parts nested in it turned
# into ports, and the part then goes through the whole flow with the one SDC.
PNR_PARTS ?= top:. csr:u_top.u_csr spad:u_top.u_spad seq:u_top.u_seq twid:u_top.u_twid \
	xform:u_top.u_xform xform_transpose:u_top.u_xform.u_transpose \
	rdma:u_top.u_rdma rdma_ret:u_top.u_rdma.u_ret rdma_align:u_top.u_rdma.u_align \
	wdma:u_top.u_wdma wdma_addr:u_top.u_wdma.u_addr wdma_issue:u_top.u_wdma.u_issue \
	loc:u_top.u_loc loc_store:u_top.u_loc.u_store loc_scale_table:u_top.u_loc.u_scale_table \
	loc_forney_table:u_top.u_loc.u_forney_table loc_deriv:u_top.u_loc.u_deriv \
	loc_forney:u_top.u_loc.u_forney kes:u_top.u_kes kes_lambda:u_top.u_kes.u_lambda \
	fix:u_top.u_fix
PNR_PART_NAMES := $(foreach part,$(PNR_PARTS),$(firstword $(subst :, ,$(part))))
PNR_PART_DIR = $(SYN_BUILD)/part
SYN_LIB_DIR = $(FLOW_HOME)/platforms/asap7/lib/NLDM
PNR_PART_LIBS = $(SYN_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
	$(SYN_LIB_DIR)/fakeram_512x8.lib $(SYN_LIB_DIR)/fakeram_256x64.lib
PNR_PART_SLANG = -D SYNTHESIS -D EV_ASAP7_MACROS -D EV_ASAP7_CELLS --compat=vcs -I rtl/pkg \
	$(filter-out +incdir+%,$(shell sed -e 's#//.*##' $(TOP_FILELIST))) $(LAYOUT_TOP_FILES)

pnr_part_netlist = $(PNR_PART_DIR)/ev_part_$1.v
pnr_part_pass = $(PNR_PART_DIR)/ev_part_$1.pass
pnr_part_results = $(PNR_PART_DIR)/$1/results/asap7/ev_part_$1/base
pnr_part_args = WORK_HOME=$(PNR_PART_DIR)/$1 DESIGN_NAME=ev_part_$1 \
	EV_PART_NETLIST=$(abspath $(call pnr_part_netlist,$1))
pnr_part_report = $(PNR_PART_DIR)/$1/reports/asap7/ev_part_$1/base/ev_summary_$2.txt

.PHONY: $(addprefix pnr-part-netlist-,$(PNR_PART_NAMES)) \
	$(addprefix synth-part-,$(PNR_PART_NAMES)) $(addprefix pnr-part-,$(PNR_PART_NAMES)) \
	$(addprefix pnr-part-timing-,$(PNR_PART_NAMES))

# The netlist and its list of pass-through ports are replaced only when they change, so
# that a part synthesized before is not synthesized again by the flow
$(addprefix pnr-part-netlist-,$(PNR_PART_NAMES)): pnr-part-netlist-%: syn-tools
	@mkdir -p $(PNR_PART_DIR)
	rm -f $(PNR_PART_DIR)/ev_part_$*.new.v $(PNR_PART_DIR)/ev_part_$*.new.pass
	EV_PARTS="$(PNR_PARTS)" EV_PART_NAME=$* EV_PART_OUT=$(PNR_PART_DIR)/ev_part_$*.new.v \
		EV_PART_PASS_OUT=$(PNR_PART_DIR)/ev_part_$*.new.pass \
		EV_PART_LIBS="$(PNR_PART_LIBS)" EV_PART_SLANG_ARGS="$(PNR_PART_SLANG)" \
		nice -n 10 yosys -q -l $(PNR_PART_DIR)/ev_part_$*.log -c syn/partition.tcl >/dev/null \
		|| { grep ERROR $(PNR_PART_DIR)/ev_part_$*.log; exit 1; }
	@for ext in v pass; do \
		new=$(PNR_PART_DIR)/ev_part_$*.new.$$ext; old=$(PNR_PART_DIR)/ev_part_$*.$$ext; \
		if cmp -s $$new $$old; then rm $$new; else mv $$new $$old; echo "$$old changed"; fi; \
	done
	@grep -c '^own' $(call pnr_part_pass,$*) | xargs echo "ev_part_$*: pass-through ports of its own:"
	@grep -c '^nested' $(call pnr_part_pass,$*) | xargs echo "ev_part_$*: ports to pass-through ports of nested parts:"

# The port budgets are fixed when the flow reads the SDC after synthesis, so a newer
# list of pass-through ports or a newer SDC sends the part back to that step
pnr_part_budgets = if [ $(call pnr_part_pass,$1) -nt $(call pnr_part_results,$1)/1_synth.sdc ] || \
	[ syn/constraints.sdc -nt $(call pnr_part_results,$1)/1_synth.sdc ]; then \
	rm -f $(call pnr_part_results,$1)/1_synth.odb $(call pnr_part_results,$1)/1_synth.sdc; fi

# Synthesis and timing of one part, for its size
$(addprefix synth-part-,$(PNR_PART_NAMES)): synth-part-%: pnr-part-netlist-%
	rm -f $(call pnr_part_report,$*,synth)
	$(call pnr_part_budgets,$*)
	$(ORFS_MAKE) $(call pnr_part_args,$*) synth
	$(ORFS_MAKE) $(call pnr_part_args,$*) RUN_SCRIPT=$(SYN_TIMING) RUN_LOG_NAME_STEM=ev_timing run
	$(SYN_CHECK) synth-part-$* $(call pnr_part_report,$*,synth)

# One part through the whole flow, then routed timing and checks
$(addprefix pnr-part-,$(PNR_PART_NAMES)): pnr-part-%: pnr-part-netlist-%
	rm -f $(call pnr_part_report,$*,final)
	$(call pnr_part_budgets,$*)
	$(ORFS_MAKE) $(call pnr_part_args,$*) finish
	$(MAKE) --no-print-directory pnr-part-timing-$*

$(addprefix pnr-part-timing-,$(PNR_PART_NAMES)): pnr-part-timing-%: syn-tools
	rm -f $(call pnr_part_report,$*,final)
	EV_STAGE=final $(ORFS_MAKE) $(call pnr_part_args,$*) RUN_SCRIPT=$(SYN_TIMING) \
		RUN_LOG_NAME_STEM=ev_timing_final run
	$(SYN_CHECK) pnr-part-$* $(call pnr_part_report,$*,final) core_um2 utilization_pct \
		recovery_WC_ps removal_WC_ps recovery_BC_ps removal_BC_ps unrouted_nets drc_errors

.PHONY: synth-parts pnr-parts
synth-parts: $(addprefix synth-part-,$(PNR_PART_NAMES))
pnr-parts: $(addprefix pnr-part-,$(PNR_PART_NAMES))
