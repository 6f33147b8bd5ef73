+incdir+rtl/pkg
rtl/pkg/ev_pkg.sv
rtl/twid/ev_twid_table_pkg.sv
rtl/common/ev_fifo.sv
rtl/common/ev_ram_1p.sv
rtl/spad/ev_bank_array.sv
rtl/xform/ev_gf_mul.sv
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
