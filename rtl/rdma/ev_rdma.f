+incdir+rtl/pkg
rtl/pkg/ev_pkg.sv
rtl/common/ev_fifo.sv
rtl/common/ev_ram_1p.sv
rtl/common/ev_id_ctx.sv
rtl/rdma/ev_rdma_pkg.sv
rtl/rdma/ev_rdma_walk.sv
rtl/rdma/ev_rdma_split.sv
rtl/rdma/ev_rdma_issue.sv
rtl/rdma/ev_rdma_ret.sv
rtl/rdma/ev_rdma_align.sv
rtl/rdma/ev_rdma_wrmux.sv
rtl/rdma/ev_rdma_ptab.sv
rtl/rdma/ev_rdma.sv
