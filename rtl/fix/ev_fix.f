+incdir+rtl/pkg
rtl/pkg/ev_pkg.sv
rtl/xform/ev_gf_mul.sv
rtl/fix/ev_fix.sv
