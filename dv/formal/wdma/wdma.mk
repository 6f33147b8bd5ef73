# Stop, completion-record and shard-error checks of ev_wdma at its ports: SymbiYosys proofs and cover

WDMA_FORMAL_DIR = $(BUILD)/formal/wdma
WDMA_FORMAL_SBY = dv/formal/wdma/wdma.sby
WDMA_FORMAL_TASKS = bmc data fail cover
WDMA_FORMAL_LIMIT = 900
WDMA_FORMAL_RTL = $(filter-out +%,$(shell cat rtl/wdma/ev_wdma.f))

FORMAL_TARGETS += formal-wdma
FORMAL_CI_TARGETS += formal-wdma
.PHONY: formal-wdma $(addprefix formal-wdma-,$(WDMA_FORMAL_TASKS))

formal-wdma: $(addprefix formal-wdma-,$(WDMA_FORMAL_TASKS))

$(addprefix formal-wdma-,$(WDMA_FORMAL_TASKS)): formal-wdma-%: $(WDMA_FORMAL_SBY) $(FORMAL_BIND_WDMA) \
		dv/formal/wdma/ev_wdma_formal.sv dv/formal/wdma/ev_wdma_fail_props.sv dv/unit/wdma/ev_wdma_lint.sv dv/unit/rdma/ev_dma_tb_pkg.sv \
		$(WDMA_FORMAL_RTL) rtl/pkg/ev_pkg.sv
	$(call formal_task,$(WDMA_FORMAL_SBY),$*,$(WDMA_FORMAL_DIR),$(WDMA_FORMAL_LIMIT))
