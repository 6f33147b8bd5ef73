# Exclusive pass port and buffer port in ev_seq_route, three owners, inputs free
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 12

[engines]
prove: abc pdr
cover: smtbmc bitwuzla

[script]
read_slang -DFORMAL -DSYNTHESIS rtl/pkg/ev_pkg.sv rtl/seq/ev_seq_route.sv \
  dv/formal/route/ev_seq_route_props.sv dv/formal/route/ev_seq_route_formal.sv \
  --top ev_seq_route_formal
prep -top ev_seq_route_formal

[files]
rtl/pkg/ev_pkg.sv rtl/pkg/ev_pkg.sv
rtl/seq/ev_seq_route.sv rtl/seq/ev_seq_route.sv
dv/formal/route dv/formal/route
