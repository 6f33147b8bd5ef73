# Simulation models of the standard cells, from the functions in the libraries
yosys -import

foreach lib $::env(EV_GATE_LIBS) {
  read_liberty -ignore_miss_func $lib
}

# The clock gate has no function in the library (it is a statetable), so the
# project's model stands in for it, as for the macros
setattr -unset init
check -assert
write_verilog -noattr $::env(EV_GATE_OUT)
