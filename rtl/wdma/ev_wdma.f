+incdir+rtl/pkg
rtl/pkg/ev_pkg.sv
rtl/common/ev_fifo.sv
rtl/common/ev_id_ctx.sv
rtl/wdma/ev_wdma_pkg.sv
rtl/wdma/ev_wdma_rows.sv
rtl/wdma/ev_wdma_front.sv
rtl/wdma/ev_wdma_addr.sv
rtl/wdma/ev_wdma_issue.sv
rtl/wdma/ev_wdma.sv
