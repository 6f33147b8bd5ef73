+incdir+rtl/pkg
rtl/pkg/ev_pkg.sv
rtl/common/ev_fifo.sv
rtl/common/ev_ram_1p.sv
rtl/xform/ev_xform_pkg.sv
rtl/xform/ev_gf_mul.sv
rtl/xform/ev_xform_lane.sv
rtl/xform/ev_xform_agen.sv
rtl/xform/ev_xform_ctrl.sv
rtl/xform/ev_xform_transpose.sv
rtl/xform/ev_xform.sv
