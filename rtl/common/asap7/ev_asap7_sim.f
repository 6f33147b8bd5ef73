rtl/common/asap7/fakeram_512x8.sv
rtl/common/asap7/fakeram_256x64.sv
rtl/common/asap7/ICGx1_ASAP7_75t_R.sv
