rtl/pkg/ev_pkg.sv
rtl/pwr/ev_pwr.sv
