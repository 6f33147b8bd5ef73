+incdir+rtl/pkg
rtl/pkg/ev_pkg.sv
rtl/common/ev_ram_1p.sv
rtl/spad/ev_bank_array.sv
rtl/xform/ev_gf_mul.sv
rtl/kes/ev_kes_pkg.sv
rtl/kes/ev_kes_inv.sv
rtl/kes/ev_kes_lambda.sv
rtl/kes/ev_kes_sweep.sv
rtl/kes/ev_kes_io.sv
rtl/kes/ev_kes_pass.sv
rtl/kes/ev_kes_track.sv
rtl/kes/ev_kes_ctrl.sv
rtl/kes/ev_kes.sv
