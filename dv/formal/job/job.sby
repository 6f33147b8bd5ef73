# ev_wdma's stop and halt from ev_seq_job and the FAILED status, inputs free in the proof
[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 16

[engines]
prove: abc pdr
cover: smtbmc bitwuzla

[script]
read_slang -DFORMAL -DSYNTHESIS rtl/pkg/ev_pkg.sv rtl/seq/ev_seq_job.sv \
  dv/formal/job/ev_seq_job_props.sv dv/formal/job/ev_seq_job_formal.sv \
  --top ev_seq_job_formal
prep -top ev_seq_job_formal
prove: chformal -assume -remove c:*_m

[files]
rtl/pkg/ev_pkg.sv rtl/pkg/ev_pkg.sv
rtl/seq/ev_seq_job.sv rtl/seq/ev_seq_job.sv
dv/formal/job dv/formal/job
