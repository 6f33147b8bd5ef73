rtl/pkg/ev_pkg.sv
rtl/common/ev_sync.sv
rtl/pwr/ev_pwr.sv
