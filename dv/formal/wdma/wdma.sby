# Stop, completion-record and shard-error checks of ev_wdma at its ports, layout build, inputs free
[tasks]
prove
bmc
data
fail
cover

[options]
prove: mode prove
bmc: mode bmc
bmc: depth 20
data: mode bmc
data: depth 13
fail: mode bmc
fail: depth 20
cover: mode cover
cover: depth 20

[engines]
prove: abc pdr
bmc: abc bmc3
data: abc bmc3
fail: abc bmc3
cover: smtbmc yices

[script]
read_slang --ignore-assertions -DSYNTHESIS -DEV_TB_CFG_LAYOUT -Irtl/pkg -Idv/unit/rdma \
  rtl/pkg/ev_pkg.sv rtl/common/ev_fifo.sv rtl/common/ev_id_ctx.sv rtl/wdma/ev_wdma_pkg.sv \
  rtl/wdma/ev_wdma_rows.sv rtl/wdma/ev_wdma_front.sv rtl/wdma/ev_wdma_addr.sv \
  rtl/wdma/ev_wdma_issue.sv rtl/wdma/ev_wdma.sv \
  dv/unit/rdma/ev_dma_tb_pkg.sv dv/unit/wdma/ev_wdma_lint.sv --top ev_wdma_lint
read_slang -DFORMAL -DSYNTHESIS -DEV_TB_CFG_LAYOUT -Irtl/pkg -Idv/unit/rdma \
  rtl/pkg/ev_pkg.sv dv/unit/rdma/ev_dma_tb_pkg.sv dv/formal/wdma/ev_wdma_props.sv \
  dv/formal/wdma/ev_wdma_fail_props.sv dv/formal/wdma/ev_wdma_formal.sv --top ev_wdma_formal
prep -top ev_wdma_formal
bmc: chformal -assert -remove c:*record_data_a c:*fail_*_a
data: chformal -assert -remove t:$check c:*record_data_a %d
fail: chformal -assert -remove t:$check c:*fail_*_a %d
# SymbiYosys names the witness signals before the abc engines map memories, and the
# trace writer stops on the FIFO flops and out-of-range read bits left unnamed then, so
# we map them to flops first for every abc task
~cover: memory_map
~cover: setundef -undriven -anyseq

[files]
rtl/pkg rtl/pkg
rtl/common rtl/common
rtl/wdma rtl/wdma
dv/unit/rdma/ev_dma_tb_pkg.sv dv/unit/rdma/ev_dma_tb_pkg.sv
dv/unit/wdma/ev_wdma_lint.sv dv/unit/wdma/ev_wdma_lint.sv
dv/formal/wdma dv/formal/wdma
