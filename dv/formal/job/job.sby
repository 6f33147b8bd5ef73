# ev_wdma's stop and halt from ev_seq_job and the FAILED status, inputs free in the proof
[tasks]
prove
status
cover

[options]
prove: mode prove
status: mode prove
cover: mode cover
cover: depth 16

[engines]
prove: abc pdr
status: abc pdr
cover: smtbmc bitwuzla

[script]
read_slang -DFORMAL -DSYNTHESIS rtl/pkg/ev_pkg.sv rtl/seq/ev_seq_job.sv \
  dv/formal/job/ev_seq_job_props.sv dv/formal/job/ev_seq_job_formal.sv \
  --top ev_seq_job_formal
prep -top ev_seq_job_formal
prove: chformal -assume -remove c:*_m
prove: chformal -assert -remove c:*status_array_a
status: chformal -assume -remove c:*_m
status: chformal -assert -remove t:$check c:*status_array_a %d
cover: chformal -assert -remove c:*status_array_a

[files]
rtl/pkg/ev_pkg.sv rtl/pkg/ev_pkg.sv
rtl/seq/ev_seq_job.sv rtl/seq/ev_seq_job.sv
dv/formal/job dv/formal/job
