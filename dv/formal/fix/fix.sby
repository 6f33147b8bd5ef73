# ev_fix turns busy only in the cycle after a request and stays busy only while one is recent
[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 8

[engines]
prove: abc pdr
cover: smtbmc bitwuzla

[script]
read_slang -DFORMAL -DSYNTHESIS -Irtl/pkg rtl/pkg/ev_pkg.sv rtl/xform/ev_gf_mul.sv rtl/fix/ev_fix.sv \
  dv/formal/fix/ev_fix_formal_pkg.sv dv/formal/fix/ev_fix_formal.sv --top ev_fix_formal
prep -top ev_fix_formal

[files]
rtl/pkg rtl/pkg
rtl/xform/ev_gf_mul.sv rtl/xform/ev_gf_mul.sv
rtl/fix/ev_fix.sv rtl/fix/ev_fix.sv
dv/formal/fix dv/formal/fix
