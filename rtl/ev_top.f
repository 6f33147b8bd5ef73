+incdir+rtl/pkg
rtl/pkg/ev_pkg.sv
rtl/common/ev_fifo.sv
rtl/common/ev_ram_1p.sv
rtl/common/ev_clock_gate.sv
rtl/common/ev_reset_sync.sv
rtl/common/ev_sync.sv
rtl/common/ev_id_ctx.sv
rtl/pwr/ev_pwr.sv
rtl/csr/ev_csr_regs_pkg.sv
rtl/csr/ev_csr_axil.sv
rtl/csr/ev_csr_coal.sv
rtl/csr/ev_csr_queue.sv
rtl/csr/ev_csr_fetch.sv
rtl/csr/ev_csr_sched.sv
rtl/csr/ev_csr.sv
rtl/rdma/ev_rdma_pkg.sv
rtl/rdma/ev_rdma_walk.sv
rtl/rdma/ev_rdma_split.sv
rtl/rdma/ev_rdma_issue.sv
rtl/rdma/ev_rdma_ret.sv
rtl/rdma/ev_rdma_align.sv
rtl/rdma/ev_rdma_wrmux.sv
rtl/rdma/ev_rdma_ptab.sv
rtl/rdma/ev_rdma.sv
rtl/wdma/ev_wdma_pkg.sv
rtl/wdma/ev_wdma_rows.sv
rtl/wdma/ev_wdma_front.sv
rtl/wdma/ev_wdma_addr.sv
rtl/wdma/ev_wdma_issue.sv
rtl/wdma/ev_wdma.sv
rtl/spad/ev_bank_array.sv
rtl/spad/ev_spad.sv
rtl/twid/ev_twid_table_pkg.sv
rtl/twid/ev_twid.sv
rtl/xform/ev_xform_pkg.sv
rtl/xform/ev_gf_mul.sv
rtl/xform/ev_xform_lane.sv
rtl/xform/ev_xform_agen.sv
rtl/xform/ev_xform_ctrl.sv
rtl/xform/ev_xform_transpose.sv
rtl/xform/ev_xform.sv
rtl/fix/ev_fix.sv
rtl/loc/ev_loc_pkg.sv
rtl/loc/ev_loc_store.sv
rtl/loc/ev_loc_table.sv
rtl/loc/ev_loc_inv.sv
rtl/loc/ev_loc_xf.sv
rtl/loc/ev_loc_ctrl.sv
rtl/loc/ev_loc_form.sv
rtl/loc/ev_loc_prod.sv
rtl/loc/ev_loc_deriv.sv
rtl/loc/ev_loc_copy.sv
rtl/loc/ev_loc_forney.sv
rtl/loc/ev_loc_fill.sv
rtl/loc/ev_loc_roots.sv
rtl/loc/ev_loc.sv
rtl/kes/ev_kes_pkg.sv
rtl/kes/ev_kes_inv.sv
rtl/kes/ev_kes_lambda.sv
rtl/kes/ev_kes_sweep.sv
rtl/kes/ev_kes_io.sv
rtl/kes/ev_kes_pass.sv
rtl/kes/ev_kes_track.sv
rtl/kes/ev_kes_ctrl.sv
rtl/kes/ev_kes.sv
rtl/seq/ev_seq_decode.sv
rtl/seq/ev_seq_job.sv
rtl/seq/ev_seq_load.sv
rtl/seq/ev_seq_tile.sv
rtl/seq/ev_seq_chunks.sv
rtl/seq/ev_seq_dec_tile.sv
rtl/seq/ev_seq_dec.sv
rtl/seq/ev_seq_verify.sv
rtl/seq/ev_seq_delta.sv
rtl/seq/ev_seq_engine.sv
rtl/seq/ev_seq_pass.sv
rtl/seq/ev_seq_route.sv
rtl/seq/ev_seq_coef.sv
rtl/seq/ev_seq_status.sv
rtl/seq/ev_seq_pbuf.sv
rtl/seq/ev_seq.sv
rtl/top/ev_top.sv
